// Omega network of the build's row width, each element carrying its source lane
module agt_perm_omega_tb
  import agt_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic [ROW_COEFS-1:0][LOG_ROW_COEFS-1:0] tag_i,
    output logic                                    valid_o,
    output logic [ROW_COEFS-1:0][LOG_ROW_COEFS-1:0] source_o
);

  typedef logic [LOG_ROW_COEFS-1:0] lane_t;

  logic rst_n;
  logic started;
  lane_t [ROW_COEFS-1:0] source;

  initial started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;
  assign rst_n = rst_ni && started;

  for (genvar x = 0; x < ROW_COEFS; x++) begin : g_source
    assign source[x] = lane_t'(x);
  end

  agt_perm_omega #(
      .LANES (ROW_COEFS),
      .data_t(lane_t),
      .side_t(logic)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(valid_i),
      .data_i (source),
      .tag_i  (tag_i),
      .side_i (1'b0),
      .valid_o(valid_o),
      .data_o (source_o),
      .side_o ()
  );

endmodule
