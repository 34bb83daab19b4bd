// agt_ram_1r1w with a free read word, for proofs that hold whatever a RAM returns
module agt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  (* anyseq *) logic [WIDTH-1:0] word;

  assign rd_data_o = word;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rd_en_i, rd_addr_i, wr_en_i, wr_addr_i, wr_data_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
