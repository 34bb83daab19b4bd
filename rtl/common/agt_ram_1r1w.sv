// One-read one-write RAM wrapper with a one-cycle read
//
// Simulation uses the behavioural array below. Synthesis builds keep the same
// array, which the flow maps onto the platform's register-file and RAM macros.
// A read and a write of one address in the same cycle return the old word.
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

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem[rd_addr_i];
    end
  end

`ifndef SYNTHESIS
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
    else $error("agt_ram_1r1w read address out of range");
    assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
    else $error("agt_ram_1r1w write address out of range");
  end
`endif

endmodule
