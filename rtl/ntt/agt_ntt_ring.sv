// Recirculating butterfly ring
//
// A block of W coefficients enters the butterfly lanes when its phase slot is
// free, goes round once per stage through the fixed constant-geometry shuffle
// and leaves after its last lap. The forward pairs lanes p and p + B and puts
// the results on lanes 2p and 2p + 1, the inverse does the reverse. Each slot
// keeps its block's lap count and side-band, and its twiddle set in a RAM read
// one cycle ahead. A block enters only with a scatter slot reserved for it and
// only if it leaves after every block already in the ring, so blocks leave in
// the order they entered.
module agt_ntt_ring
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       blk_valid_i,
    output logic                                       blk_ready_o,
    input  blk_t                                       blk_i,
    input  blk_info_t                                  blk_info_i,
    input  logic                                       set_valid_i,
    output logic                                       set_ready_o,
    input  set_t                                       set_i,
    input  logic      [LIMB_CONTEXTS-1:0]              ctx_inverse_i,
    input  agt_coef_t [LIMB_CONTEXTS-1:0]              ctx_q_i,
    input  agt_mu_t   [LIMB_CONTEXTS-1:0]              ctx_mu_i,
    input  logic      [LIMB_CONTEXTS-1:0][QBITS_W-1:0] ctx_qbits_i,
    input  logic                                       slot_free_i,
    output logic                                       exit_valid_o,
    output blk_t                                       exit_o,
    output logic      [        MAP_W-1:0]              exit_wmap_o,
    output logic      [      LOG_G_W-1:0]              exit_log_g_o,
    output logic                                       idle_o
);

  localparam int unsigned B = BUTTERFLIES;
  localparam int unsigned HORIZON_W = $clog2(LAPS_MAX * RING_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(SCATTER_SLOTS + 1);
  localparam int unsigned SET_W = SET_COEFS * COEF_W;

  typedef struct packed {
    logic valid;
    logic inverse;
    logic [LAP_W-1:0] lap;
    blk_info_t info;
  } slot_t;

  typedef logic [PHASE_W-1:0] phase_t;

  // Phase and slots
  logic blk_inverse;
  phase_t phase_q;
  phase_t phase_next;
  slot_t [RING_DEPTH-1:0] slot_q;
  slot_t current;
  logic finishing;
  logic recirculate;
  logic enter;
  logic [HORIZON_W-1:0] horizon_q;
  logic [CREDIT_W-1:0] credit_q;
  logic [HORIZON_W-1:0] enter_span;

  assign blk_inverse = ctx_inverse_i[blk_info_i.ctx];
  assign phase_next = (phase_q == phase_t'(RING_DEPTH - 1)) ? '0 : phase_q + 1'b1;
  assign current = slot_q[phase_q];
  assign finishing = current.valid && (current.lap == current.info.laps - 1'b1);
  assign recirculate = current.valid && !finishing;
  assign enter_span = HORIZON_W'(blk_info_i.laps) * HORIZON_W'(RING_DEPTH);
  assign enter = !recirculate && blk_valid_i && set_valid_i && (credit_q != '0)
      && (enter_span > horizon_q);

  assign blk_ready_o = enter;
  assign set_ready_o = enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      slot_q    <= '0;
      horizon_q <= '0;
      credit_q  <= CREDIT_W'(SCATTER_SLOTS);
    end else begin
      phase_q <= phase_next;
      if (enter) begin
        slot_q[phase_q] <= '{valid: 1'b1, inverse: blk_inverse, lap: '0, info: blk_info_i};
      end else if (recirculate) begin
        slot_q[phase_q].lap <= current.lap + 1'b1;
      end else if (finishing) begin
        slot_q[phase_q].valid <= 1'b0;
      end
      if (enter) begin
        horizon_q <= enter_span - 1'b1;
      end else if (horizon_q != '0) begin
        horizon_q <= horizon_q - 1'b1;
      end
      credit_q <= credit_q - CREDIT_W'(enter) + CREDIT_W'(slot_free_i);
    end
  end

  // Lanes leaving the butterflies
  logic bfly_valid;
  agt_coef_t [B-1:0] bfly_x;
  agt_coef_t [B-1:0] bfly_y;
  blk_t ring_out;
  logic out_inverse;

  assign out_inverse = current.inverse;

  always_comb begin
    for (int unsigned l = 0; l < ROW_COEFS; l++) begin
      if (out_inverse) begin
        ring_out[l] = (l < B) ? bfly_x[l%B] : bfly_y[l%B];
      end else begin
        ring_out[l] = (l % 2 == 0) ? bfly_x[l/2] : bfly_y[l/2];
      end
    end
  end

  assign exit_valid_o = finishing;
  assign exit_o = ring_out;
  assign exit_wmap_o = current.info.wmap;
  assign exit_log_g_o = current.info.log_g;

  // Lanes entering the butterflies
  blk_t ring_in;
  logic in_valid;
  logic in_inverse;
  agt_coef_t in_q;
  agt_mu_t in_mu;
  logic [QBITS_W-1:0] in_qbits;
  logic [LAP_W-1:0] in_lap;
  logic [LAP_W-1:0] in_laps;
  logic [LAP_W-1:0] in_stage;
  agt_coef_t [B-1:0] in_a;
  agt_coef_t [B-1:0] in_b;
  agt_coef_t [B-1:0] in_w;

  assign in_valid = enter || recirculate;
  assign ring_in = enter ? blk_i : ring_out;
  // Both contexts are looked up ahead of the entry decision, which then picks
  // one, so the context count stays off the path from enter to the lanes
  assign in_inverse = enter ? blk_inverse : current.inverse;
  assign in_q = enter ? ctx_q_i[blk_info_i.ctx] : ctx_q_i[current.info.ctx];
  assign in_mu = enter ? ctx_mu_i[blk_info_i.ctx] : ctx_mu_i[current.info.ctx];
  assign in_qbits = enter ? ctx_qbits_i[blk_info_i.ctx] : ctx_qbits_i[current.info.ctx];
  assign in_lap = enter ? '0 : current.lap + 1'b1;
  assign in_laps = enter ? blk_info_i.laps : current.info.laps;
  assign in_stage = in_inverse ? in_laps - 1'b1 - in_lap : in_lap;

  always_comb begin
    for (int unsigned p = 0; p < B; p++) begin
      in_a[p] = in_inverse ? ring_in[2*p] : ring_in[p];
      in_b[p] = in_inverse ? ring_in[2*p+1] : ring_in[p+B];
    end
  end

  // Twiddle sets by phase; a block entering now takes its set straight from the input
  logic [SET_W-1:0] set_ram_data;
  set_t set_now;

  agt_ram_1r1w #(
      .WIDTH(SET_W),
      .DEPTH(RING_DEPTH)
  ) u_set_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(phase_next),
      .rd_data_o(set_ram_data),
      .wr_en_i  (enter),
      .wr_addr_i(phase_q),
      .wr_data_i(set_i)
  );

  assign set_now = enter ? set_i : set_t'(set_ram_data);

  // Stage k of a block gives pair p the entry 2^k - 1 + (p mod 2^k)
  always_comb begin
    for (int unsigned p = 0; p < B; p++) begin
      in_w[p] = set_now[0];
      for (int unsigned k = 1; k < LAPS_MAX; k++) begin
        if (in_stage == LAP_W'(k)) begin
          in_w[p] = set_now[(1<<k)-1+(p%(1<<k))];
        end
      end
    end
  end

  agt_ntt_bfly #(
      .LANES(B)
  ) u_bfly (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (in_valid),
      .inverse_i(in_inverse),
      .q_i      (in_q),
      .mu_i     (in_mu),
      .qbits_i  (in_qbits),
      .a_i      (in_a),
      .b_i      (in_b),
      .w_i      (in_w),
      .valid_o  (bfly_valid),
      .x_o      (bfly_x),
      .y_o      (bfly_y)
  );

  always_comb begin
    idle_o = 1'b1;
    for (int unsigned i = 0; i < RING_DEPTH; i++) begin
      if (slot_q[i].valid) begin
        idle_o = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) bfly_valid == current.valid)
  else $error("agt_ntt_ring slot and butterfly output disagree");
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(SCATTER_SLOTS))
  else $error("agt_ntt_ring scatter credit overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter |-> blk_info_i.laps != '0)
  else $error("agt_ntt_ring block without laps");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_valid_i && !blk_ready_o |=> blk_valid_i)
  else $error("agt_ntt_ring block withdrawn");
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i && !set_ready_o |=> set_valid_i)
  else $error("agt_ntt_ring twiddle set withdrawn");
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && finishing);
`endif

endmodule
