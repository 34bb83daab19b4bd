// Destination tags, sign changes and lane wiring of automorphism blocks
//
// Before each pass the lane table is filled with a times the storage offset
// of every network lane, one lane bit per cycle through the lane adders. A
// block then adds its own base term to each table entry, and the destination
// field of that sum replaces the field in the lane's index. In the first pass
// of the coefficient domain the bit above the field selects the sign change.
module agt_perm_auto_tag
  import agt_pkg::*;
  import agt_perm_auto_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    setup_valid_i,
    input  pass_const_t             setup_i,
    output logic                    idle_o,
    output logic                    loaded_o,
    output sum_t                    a_shift_o,
    output sum_t                    b_shift_o,
    input  logic                    blk_valid_i,
    input  sum_t                    blk_base_i,
    input  beta_t                   blk_beta_i,
    input  logic                    blk_last_i,
    input  side_t                   blk_side_i,
    input  agt_coef_t   [LANES-1:0] blk_data_i,
    output logic                    out_valid_o,
    output agt_coef_t   [LANES-1:0] out_data_o,
    output lane_t       [LANES-1:0] out_tag_o,
    output side_t                   out_side_o,
    output logic                    out_eval_o,
    output logic                    out_single_o
);

  typedef logic [$clog2(LANE_W+1)-1:0] step_t;
  typedef logic [$clog2(LANE_W)-1:0] bit_t;

  pass_const_t pass_q;
  sum_t delta_three_q;
  logic busy_q;
  logic loaded_q;
  logic setup_active;
  logic term_valid_q;
  step_t step_q;
  bit_t step_bit;
  bit_t term_step_q;
  sum_t term_q;
  sum_t sign_mask;
  logic v1_q;
  logic last1_q;
  logic last1_done;
  side_t side1_q;
  sum_t base1_q;
  sum_t delta;
  logic v2_q;
  side_t side2_q;
  sum_t [LANES-1:0] table_q;
  sum_t [LANES-1:0] sum_q;
  agt_coef_t [LANES-1:0] data_q;
  logic v3_q;

  // Table fill
  assign setup_active = busy_q && !loaded_q;
  assign step_bit = (32'(step_q) < LANE_W) ? bit_t'(step_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      loaded_q <= 1'b0;
      step_q <= '0;
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= setup_active && (32'(step_q) < LANE_W);
      if (setup_valid_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (setup_active && 32'(step_q) < LANE_W) begin
        step_q <= step_q + 1'b1;
      end
      if (setup_active && term_valid_q && 32'(term_step_q) == LANE_W - 1) begin
        loaded_q <= 1'b1;
      end
      if (last1_done) begin
        busy_q   <= 1'b0;
        loaded_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_valid_i) begin
      pass_q <= setup_i;
      delta_three_q <= setup_i.delta_one + setup_i.delta_two;
    end
    if (setup_active) begin
      term_q <= shift_left(pass_q.a_shift, pass_q.term_bit[step_bit]);
      term_step_q <= step_bit;
    end
  end

  assign idle_o    = !busy_q;
  assign loaded_o  = loaded_q;
  assign a_shift_o = pass_q.a_shift;
  assign b_shift_o = pass_q.b_shift;

  // Block base term

  always_comb begin
    case (blk_beta_i)
      2'd1:    delta = pass_q.delta_one;
      2'd2:    delta = pass_q.delta_two;
      2'd3:    delta = delta_three_q;
      default: delta = '0;
    endcase
  end

  assign last1_done = v1_q && last1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= blk_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_valid_i) begin
      base1_q <= blk_base_i + delta;
      last1_q <= blk_last_i;
      side1_q <= blk_side_i;
    end
  end

  // Lane sums and wiring into network order

  for (genvar x = 0; x < LANES; x++) begin : g_lane
    localparam lane_t LANE = lane_t'(x);

    sum_t addend;
    sum_t augend;
    sum_t total;

    assign augend = (setup_active && term_step_q == '0) ? '0 : table_q[x];
    assign addend = setup_active ? (LANE[term_step_q] ? term_q : '0) : base1_q;
    assign total  = augend + addend;

    always_ff @(posedge clk_i) begin
      if (setup_active && term_valid_q) begin
        table_q[x] <= total;
      end
      if (v1_q) begin
        sum_q[x] <= total;
        if (pass_q.single) begin
          data_q[x] <= pass_q.eval ? blk_data_i[net_source(LANE, 1'b1, 1'b1)] :
              blk_data_i[net_source(LANE, 1'b0, 1'b1)];
        end else begin
          data_q[x] <= pass_q.eval ? blk_data_i[net_source(LANE, 1'b1, 1'b0)] :
              blk_data_i[net_source(LANE, 1'b0, 1'b0)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      side2_q <= side1_q;
    end
  end

  // Tags and sign changes
  assign sign_mask = shift_left(sum_t'(1), pass_q.sign_bit);


  for (genvar x = 0; x < LANES; x++) begin : g_out
    localparam lane_t LANE = lane_t'(x);

    lane_t field;
    logic negate;
    agt_coef_t difference;

    assign field = sum_q[x][FIELD_LSB+:LANE_W];
    assign negate = pass_q.sign_en && ((sum_q[x] & sign_mask) != '0);
    assign difference = pass_q.q - data_q[x];

    always_ff @(posedge clk_i) begin
      if (v2_q) begin
        out_tag_o[x]  <= (LANE & ~pass_q.field_mask) | (field & pass_q.field_mask);
        out_data_o[x] <= (negate && data_q[x] != '0) ? difference : data_q[x];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      out_side_o   <= side2_q;
      out_eval_o   <= pass_q.eval;
      out_single_o <= pass_q.single;
    end
  end

  assign out_valid_o = v3_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_valid_i |-> !busy_q)
  else $error("agt_perm_auto_tag setup while a pass is loaded");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid_i |-> loaded_q)
  else $error("agt_perm_auto_tag block without a loaded table");
  assert property (@(posedge clk_i) disable iff (!rst_ni) v1_q |-> !setup_active)
  else $error("agt_perm_auto_tag block met the table fill");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pass_q.sign_bit) < SUM_W || !busy_q)
  else $error("agt_perm_auto_tag sign bit outside the lane sum");
`endif

endmodule
