// Corner-turn buffer of four quarter RAMs
//
// A group of G vectors holds G blocks. Unit c of vector v (coefficient c of
// every word) is quarter {c_low, v} of block c_high, where c_high is the top
// log2(G) bits of c. The unit sits in RAM c ^ (v << (2 - log2 G)) at slot
// base + v, so a vector touches each RAM once at one slot and a block touches
// each RAM once at its own slot. The gather writes vectors and reads blocks,
// the scatter writes blocks and reads vectors.
module agt_perm_turn
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter bit SCATTER = 1'b0,
    parameter int unsigned SLOTS = 16,
    localparam int unsigned BUF_W = $clog2(SLOTS)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               wr_en_i,
    input  logic [  BUF_W-1:0] wr_base_i,
    input  logic [        1:0] wr_index_i,
    input  logic [LOG_G_W-1:0] wr_log_g_i,
    input  blk_t               wr_data_i,
    input  logic               rd_en_i,
    input  logic [  BUF_W-1:0] rd_base_i,
    input  logic [        1:0] rd_index_i,
    input  logic [LOG_G_W-1:0] rd_log_g_i,
    output blk_t               rd_data_o
);

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_COEFS = ROW_COEFS / QUARTERS;
  localparam int unsigned QUARTER_W = QUARTER_COEFS * COEF_W;

  typedef agt_coef_t [QUARTER_COEFS-1:0] quarter_t;
  typedef logic [BUF_W-1:0] slot_t;

  // Block side: RAM m holds vector (m >> s) ^ beta and quarter {m & low, v}
  function automatic logic [1:0] block_vector(input logic [1:0] ram, input logic [1:0] beta,
                                              input logic [LOG_G_W-1:0] log_g);
    logic [1:0] shift;
    shift = 2'd2 - log_g;
    return (ram >> shift) ^ beta;
  endfunction

  function automatic logic [1:0] block_quarter(input logic [1:0] ram, input logic [1:0] beta,
                                               input logic [LOG_G_W-1:0] log_g);
    logic [1:0] shift;
    logic [1:0] low;
    shift = 2'd2 - log_g;
    low   = 2'(ram) & ((2'd1 << shift) - 2'd1);
    return (low << log_g) | block_vector(ram, beta, log_g);
  endfunction

  // Vector side: RAM m holds unit m ^ (v << s)
  function automatic logic [1:0] vector_unit(input logic [1:0] ram, input logic [1:0] v,
                                             input logic [LOG_G_W-1:0] log_g);
    logic [1:0] shift;
    shift = 2'd2 - log_g;
    return ram ^ (v << shift);
  endfunction

  function automatic quarter_t unit_of(input blk_t vector, input logic [1:0] unit);
    quarter_t quarter;
    for (int unsigned d = 0; d < QUARTER_COEFS; d++) begin
      quarter[d] = vector[4*d+32'(unit)];
    end
    return quarter;
  endfunction

  quarter_t [QUARTERS-1:0]                ram_wr_data;
  slot_t    [QUARTERS-1:0]                ram_wr_addr;
  slot_t    [QUARTERS-1:0]                ram_rd_addr;
  logic     [QUARTERS-1:0][QUARTER_W-1:0] ram_rd_data;
  logic     [         1:0]                rd_index_q;
  logic     [ LOG_G_W-1:0]                rd_log_g_q;

  // Write routing
  always_comb begin
    for (int unsigned m = 0; m < QUARTERS; m++) begin
      if (SCATTER) begin
        ram_wr_addr[m] = wr_base_i + slot_t'(block_vector(2'(m), wr_index_i, wr_log_g_i));
        ram_wr_data[m] =
            wr_data_i[QUARTER_COEFS*block_quarter(2'(m), wr_index_i, wr_log_g_i)+:QUARTER_COEFS];
      end else begin
        ram_wr_addr[m] = wr_base_i + slot_t'(wr_index_i);
        ram_wr_data[m] = unit_of(wr_data_i, vector_unit(2'(m), wr_index_i, wr_log_g_i));
      end
    end
  end

  // Read addresses
  always_comb begin
    for (int unsigned m = 0; m < QUARTERS; m++) begin
      if (SCATTER) begin
        ram_rd_addr[m] = rd_base_i + slot_t'(rd_index_i);
      end else begin
        ram_rd_addr[m] = rd_base_i + slot_t'(block_vector(2'(m), rd_index_i, rd_log_g_i));
      end
    end
  end

  for (genvar m = 0; m < QUARTERS; m++) begin : g_ram
    agt_ram_1r1w #(
        .WIDTH(QUARTER_W),
        .DEPTH(SLOTS)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(ram_rd_addr[m]),
        .rd_data_o(ram_rd_data[m]),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(ram_wr_addr[m]),
        .wr_data_i(ram_wr_data[m])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_index_q <= rd_index_i;
      rd_log_g_q <= rd_log_g_i;
    end
  end

  // Read routing: quarter {c_low, v} of block beta is in RAM ((beta ^ v) << s) | c_low
  function automatic logic [1:0] quarter_ram(input logic [1:0] quarter, input logic [1:0] beta,
                                             input logic [LOG_G_W-1:0] log_g);
    logic [1:0] shift;
    logic [1:0] v;
    shift = 2'd2 - log_g;
    v = quarter & ((2'd1 << log_g) - 2'd1);
    return (((beta ^ v) << shift) | (quarter >> log_g));
  endfunction

  for (genvar u = 0; u < QUARTERS; u++) begin : g_read
    if (SCATTER) begin : g_vector
      logic [1:0] ram;
      quarter_t quarter;
      assign ram = vector_unit(2'(u), rd_index_q, rd_log_g_q);
      assign quarter = quarter_t'(ram_rd_data[ram]);
      for (genvar d = 0; d < QUARTER_COEFS; d++) begin : g_word
        assign rd_data_o[4*d+u] = quarter[d];
      end
    end else begin : g_block
      logic [1:0] ram;
      assign ram = quarter_ram(2'(u), rd_index_q, rd_log_g_q);
      assign rd_data_o[QUARTER_COEFS*u+:QUARTER_COEFS] = quarter_t'(ram_rd_data[ram]);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_en_i |-> wr_log_g_i <= LOG_G_W'(2) && (wr_index_i >> wr_log_g_i) == '0)
  else $error("agt_perm_turn write outside its group");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_en_i |-> rd_log_g_i <= LOG_G_W'(2) && (rd_index_i >> rd_log_g_i) == '0)
  else $error("agt_perm_turn read outside its group");
`endif

endmodule
