// Scratchpad vector of one pass, group and vector index
//
// Rows are counted from the start of the limb buffer, and word column k of row
// r sits in bank k + skew(r). Row passes read whole rows. A full-build column
// pass reads all rows of R <= 64 as one vector per group, or 64 consecutive
// rows of one word column per vector. The small build reads 16 consecutive
// rows of one word column, or for its first pass at N = 2^13 and 2^14 the rows
// r + 64t of every second or fourth word column, where the skew adds 5t.
module agt_ntt_addr
  import agt_pkg::*;
  import agt_ntt_pkg::*;
(
    input  agt_job_t           job_i,
    input  agt_row_t           base_i,
    input  agt_logn_t          log_n_i,
    input  pass_t              pass_i,
    input  logic         [7:0] group_i,
    input  logic         [1:0] index_i,
    output agt_vrd_req_t       req_o
);

  typedef logic [BANK_IDX_W-1:0] bank_t;

  logic [4:0] log_rows;
  agt_row_t row;
  agt_rot_t rot;
  logic [1:0] low_span;
  logic [1:0] low_mask;
  logic [1:0] low_group;
  logic [7:0] high_group;

  assign log_rows   = log_n_i - 5'(LOG_ROW_COEFS);
  assign low_span   = 2'(pass_i.laps);
  assign low_mask   = (2'd1 << low_span) - 2'd1;
  assign low_group  = group_i[1:0] & low_mask;
  assign high_group = group_i >> low_span;

  // Rotation, and the row of a whole-row access
  always_comb begin
    row = '0;
    rot = '0;
    case (pass_i.kind)
      PASS_ROW: begin
        row = agt_row_t'(bit_reverse(group_i, log_rows));
        rot = agt_row_skew(row);
      end
      PASS_COL: begin
        rot = (log_rows <= 5'd6) ? agt_rot_t'(group_i) : agt_rot_t'(group_i) + agt_rot_t'(index_i);
      end
      PASS_COLB: begin
        rot = agt_rot_t'(group_i[3:0]) + agt_rot_t'(index_i) +
            agt_rot_t'(5 * 32'(bit_reverse(group_i >> 4, pass_i.high_bits)));
      end
      default: begin
        rot = agt_rot_t'(low_group) + agt_row_skew(agt_row_t'(high_group));
      end
    endcase
  end

  // Bank addresses
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_t lane;
    logic [1:0] lane_low;
    agt_row_t offset;

    assign lane = bank_t'(b) - rot;
    assign lane_low = lane[1:0] & low_mask;

    always_comb begin
      case (pass_i.kind)
        PASS_ROW: offset = row;
        PASS_COL: begin
          if (log_rows <= 5'd6) begin
            offset = agt_row_t'(lane) & ((agt_row_t'(1) << log_rows) - 1'b1);
          end else begin
            offset = agt_row_t'({index_i, lane});
          end
        end
        PASS_COLB: begin
          offset = agt_row_t'(bit_reverse(group_i >> 4, pass_i.high_bits)) * agt_row_t'(64) +
              agt_row_t'(index_i) * agt_row_t'(16) + agt_row_t'(lane);
        end
        default: begin
          offset = agt_row_t'(high_group) + agt_row_t'(64) * agt_row_t'(lane_low);
        end
      endcase
    end

    assign req_o.addr[b] = base_i + offset;
  end

  assign req_o.job = job_i;
  assign req_o.rot = rot;

endmodule
