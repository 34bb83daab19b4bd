// Partition size of a key switch job
//
// The partition holds the constant table, the input buffers of a conversion
// slice and the conversion ring of the output threads. The table length comes
// from the record count, and the input buffers get what the scratchpad leaves
// after the ring, up to K. The pipeline runs freely on held inputs and its
// outputs are valid KSW_SIZE_CYCLES cycles after they last changed.
module agt_ksw_size
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter int unsigned SPAD_PAGES = PAGES
) (
    input  logic                    clk_i,
    input  logic      [COUNT_W-1:0] limbs_i,
    input  logic      [COUNT_W-1:0] alpha_i,
    input  logic      [COUNT_W-1:0] p_limbs_i,
    input  agt_logn_t               log_n_i,
    output logic      [        2:0] table_limbs_o,
    output logic      [COUNT_W-1:0] in_bufs_o,
    output logic      [ PAGE_W-1:0] pages_o,
    output logic                    room_ok_o
);

  localparam int unsigned SPAD_ROWS = SPAD_PAGES * PAGE_ROWS;
  localparam int unsigned NUM_W = 12;
  localparam int unsigned ROWS_W = 18;
  localparam int unsigned EXTRA_RECORDS = 4;

  typedef logic [NUM_W-1:0] num_t;

  logic [LOGN_W-1:0] log_rows;

  assign log_rows = log_n_i - LOGN_W'(LOG_ROW_COEFS);

  // Digit bounds and record stride
  num_t stride_q;
  num_t alpha2_q;
  num_t alpha3_q;
  num_t tail_q;
  num_t cap_q;
  num_t round_q;
  logic [LOGN_W-1:0] record_shift_q;

  always_ff @(posedge clk_i) begin
    stride_q <= num_t'(1) + num_t'(limbs_i) + num_t'(p_limbs_i);
    alpha2_q <= num_t'(alpha_i) << 1;
    alpha3_q <= num_t'(alpha_i) + (num_t'(alpha_i) << 1);
    tail_q <= num_t'(limbs_i) + num_t'(EXTRA_RECORDS);
    cap_q <= num_t'(ROWS_W'(SPAD_ROWS) >> log_rows);
    round_q <= (num_t'(1) << (log_n_i - LOGN_W'($clog2(TABLE_RECORD)))) - 1'b1;
    record_shift_q <= log_n_i - LOGN_W'($clog2(TABLE_RECORD));
  end

  // Digit count
  logic [2:0] digits_q;
  num_t stride3_q;
  num_t room9_q;

  always_ff @(posedge clk_i) begin
    digits_q <= 3'd1 + 3'(num_t'(limbs_i) > num_t'(alpha_i)) + 3'(num_t'(limbs_i) > alpha2_q) +
        3'(num_t'(limbs_i) > alpha3_q);
    stride3_q <= stride_q + (stride_q << 1);
    room9_q <= cap_q - num_t'(KSW_RING_BUFS);
  end

  // Records of the table
  num_t digit_records_q;
  num_t records_q;
  logic [2:0] table_q;

  always_ff @(posedge clk_i) begin
    unique case (digits_q)
      3'd1: digit_records_q <= stride_q;
      3'd2: digit_records_q <= stride_q << 1;
      3'd3: digit_records_q <= stride3_q;
      default: digit_records_q <= stride_q << 2;
    endcase
    records_q <= digit_records_q + tail_q;
    table_q   <= 3'((records_q + round_q) >> record_shift_q);
  end

  // Input buffers, output threads and partition
  num_t room_q;
  num_t in_bufs_q;
  num_t fixed_q;
  num_t bufs_q;
  logic [ROWS_W-1:0] rows;
  logic [PAGE_W-1:0] pages_q;

  assign rows = (ROWS_W'(bufs_q) << log_rows) + ROWS_W'(PAGE_ROWS - 1);

  always_ff @(posedge clk_i) begin
    room_q <= room9_q - num_t'(table_q);
    in_bufs_q <= (room_q < num_t'(p_limbs_i)) ? room_q : num_t'(p_limbs_i);
    fixed_q <= num_t'(table_q) + in_bufs_q;
    bufs_q <= fixed_q + num_t'(KSW_RING_BUFS);
    pages_q <= PAGE_W'(rows >> PAGE_SHIFT);
  end

  assign table_limbs_o = table_q;
  assign in_bufs_o = COUNT_W'(in_bufs_q);
  assign pages_o = pages_q;
  assign room_ok_o = !room_q[NUM_W-1] && (room_q != '0);

endmodule
