// One-read one-write RAM wrapper with a one-cycle read
//
// Simulation uses the behavioural array below, in which a read and a write of
// one address in the same cycle return the old word. With AGT_ASAP7_MACROS
// defined, an array over MACRO_MIN_BITS is built from the platform's register
// files instead, and the read data of such a collision is the macro's.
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

`ifdef AGT_ASAP7_MACROS
  // Smaller arrays stay in flip-flops
  localparam longint unsigned MACRO_MIN_BITS = 4096;

  if (longint'(WIDTH) * longint'(DEPTH) > MACRO_MIN_BITS) begin : g_macro
    agt_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i)
    );
  end else begin : g_array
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
  end
`else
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
`endif

`ifndef SYNTHESIS
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
    else $error("agt_ram_1r1w read address out of range");
    assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
    else $error("agt_ram_1r1w write address out of range");
  end
`endif

endmodule
