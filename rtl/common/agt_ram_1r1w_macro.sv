// ASAP7 register-file tiling behind agt_ram_1r1w
//
// The array is cut into a grid of fakeregfile macros, rows by address and
// columns by data bit. One macro shape is used for the whole grid, the one
// that gives the least macro area. A read enables only the addressed row, and
// the row index is registered with the read so the output multiplexer selects
// that row until the next read, which keeps the wrapper's hold behaviour.
module agt_ram_1r1w_macro #(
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

  // Platform shapes, area in thousandths of a square micron
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam longint unsigned SHAPE_AREA[SHAPES] = '{275188, 229324, 82413};

  function automatic int unsigned tiles(int unsigned total, int unsigned size);
    return (total + size - 1) / size;
  endfunction

  function automatic int unsigned best_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      area = longint'(tiles(DEPTH, SHAPE_DEPTH[shape])) *
          longint'(tiles(WIDTH, SHAPE_WIDTH[shape])) * SHAPE_AREA[shape];
      if (area < best_area) begin
        best_area = area;
        best      = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
  localparam int unsigned GRID_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [GRID_W-1:0] grid_word_t;

  macro_addr_t            rd_macro_addr;
  macro_addr_t            wr_macro_addr;
  row_t                   rd_row;
  row_t                   wr_row;
  row_t                   rd_row_q;
  grid_word_t             wr_grid_data;
  grid_word_t  [ROWS-1:0] rd_grid_data;

  // Address split into macro row and macro address
  if (ADDR_W > MACRO_ADDR_W) begin : g_split
    assign rd_macro_addr = rd_addr_i[MACRO_ADDR_W-1:0];
    assign wr_macro_addr = wr_addr_i[MACRO_ADDR_W-1:0];
    assign rd_row        = row_t'(rd_addr_i[ADDR_W-1:MACRO_ADDR_W]);
    assign wr_row        = row_t'(wr_addr_i[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_single
    assign rd_macro_addr = macro_addr_t'(rd_addr_i);
    assign wr_macro_addr = macro_addr_t'(wr_addr_i);
    assign rd_row        = '0;
    assign wr_row        = '0;
  end

  assign wr_grid_data = grid_word_t'(wr_data_i);

  // Row of the last read
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic rd_enable;
    logic wr_enable;

    assign rd_enable = rd_en_i && (rd_row == row_t'(row));
    assign wr_enable = wr_en_i && (wr_row == row_t'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [MACRO_WIDTH-1:0] wr_data;
      logic [MACRO_WIDTH-1:0] rd_data;

      assign wr_data = wr_grid_data[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign rd_grid_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = rd_data;

      if (SHAPE == 0) begin : g_regfile_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_enable),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data),
            .wclk     (clk_i),
            .wen_in   (wr_enable),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data),
            .wmask_in ('1)
        );
      end else if (SHAPE == 1) begin : g_regfile_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_enable),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data),
            .wclk     (clk_i),
            .wen_in   (wr_enable),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data),
            .wmask_in ('1)
        );
      end else begin : g_regfile_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_enable),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data),
            .wclk     (clk_i),
            .wen_in   (wr_enable),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data),
            .wmask_in ('1)
        );
      end
    end
  end

  assign rd_data_o = WIDTH'(rd_grid_data[rd_row_q]);

endmodule
