// Self-routing Omega network
//
// Each of the log2(LANES) stages is a perfect shuffle followed by a column of
// 2x2 switches, and switch i joins lanes i and i + LANES/2. A switch swaps when
// its upper input's tag has a one in the bit of that stage, most significant
// bit first, so every element leaves on the lane named by its tag. The tags
// must form a permutation that the network passes without conflict, which
// holds for every map that is affine with an odd factor on one bit field of
// the lane and leaves the other bits alone.
module agt_perm_omega #(
    parameter  int unsigned LANES          = 256,
    parameter  type         data_t         = logic         [35:0],
    parameter  type         side_t         = logic,
    parameter  int unsigned STAGES_PER_REG = 2,
    localparam int unsigned LANE_W         = $clog2(LANES)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  data_t [LANES-1:0]             data_i,
    input  logic  [LANES-1:0][LANE_W-1:0] tag_i,
    input  side_t                         side_i,
    output logic                          valid_o,
    output data_t [LANES-1:0]             data_o,
    output side_t                         side_o
);

  localparam int unsigned HALF = LANES / 2;

  typedef data_t [LANES-1:0] lanes_t;
  typedef logic [LANES-1:0][LANE_W-1:0] tags_t;

  for (genvar s = 0; s < LANE_W; s++) begin : g_stage
    localparam int unsigned ROUTE_BIT = LANE_W - 1 - s;
    localparam bit REGISTERED = ((s + 1) % STAGES_PER_REG == 0) || (s == LANE_W - 1);

    lanes_t in_data;
    tags_t in_tag;
    logic in_valid;
    side_t in_side;
    lanes_t out_data;
    tags_t out_tag;
    logic out_valid;
    side_t out_side;
    lanes_t switched_data;
    tags_t switched_tag;
    logic [HALF-1:0] route_upper;
    logic [HALF-1:0] route_lower;

    if (s == 0) begin : g_first
      assign in_data  = data_i;
      assign in_tag   = tag_i;
      assign in_valid = valid_i;
      assign in_side  = side_i;
    end else begin : g_next
      assign in_data  = g_stage[s-1].out_data;
      assign in_tag   = g_stage[s-1].out_tag;
      assign in_valid = g_stage[s-1].out_valid;
      assign in_side  = g_stage[s-1].out_side;
    end

    // Shuffle and switch
    for (genvar i = 0; i < HALF; i++) begin : g_switch
      assign route_upper[i] = in_tag[i][ROUTE_BIT];
      assign route_lower[i] = in_tag[i+HALF][ROUTE_BIT];
      assign switched_data[2*i] = route_upper[i] ? in_data[i+HALF] : in_data[i];
      assign switched_data[2*i+1] = route_upper[i] ? in_data[i] : in_data[i+HALF];
      assign switched_tag[2*i] = route_upper[i] ? in_tag[i+HALF] : in_tag[i];
      assign switched_tag[2*i+1] = route_upper[i] ? in_tag[i] : in_tag[i+HALF];
    end

    if (REGISTERED) begin : g_register
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_valid <= 1'b0;
        end else begin
          out_valid <= in_valid;
        end
      end

      always_ff @(posedge clk_i) begin
        if (in_valid) begin
          out_data <= switched_data;
          out_tag  <= switched_tag;
          out_side <= in_side;
        end
      end
    end else begin : g_wire
      assign out_data  = switched_data;
      assign out_tag   = switched_tag;
      assign out_valid = in_valid;
      assign out_side  = in_side;
    end
  end

  assign valid_o = g_stage[LANE_W-1].out_valid;
  assign data_o  = g_stage[LANE_W-1].out_data;
  assign side_o  = g_stage[LANE_W-1].out_side;

`ifndef SYNTHESIS
  // The two inputs of every switch want different outputs
  for (genvar s = 0; s < LANE_W; s++) begin : g_conflict
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     g_stage[s].in_valid |-> (g_stage[s].route_upper ^ g_stage[s].route_lower) == '1)
    else $error("agt_perm_omega switch conflict in stage %0d", s);
  end
  tags_t arrival;

  for (genvar z = 0; z < LANES; z++) begin : g_arrival
    assign arrival[z] = LANE_W'(z);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> g_stage[LANE_W-1].out_tag == arrival)
  else $error("agt_perm_omega element left on the wrong lane");
  if (LANES != (1 << LANE_W) || LANES < 4) begin : g_lanes_check
    $error("agt_perm_omega needs a power of two of at least four lanes");
  end
`endif

endmodule
