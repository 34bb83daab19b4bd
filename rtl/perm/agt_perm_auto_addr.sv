// Bank addresses, rotation and storage index of one automorphism vector
//
// Vector `index` of a pass is decoded into its pattern fields, and each bank's
// row follows from the data lane the bank serves under the vector's rotation.
// The patterns are those of the Scratchpad document, section Bank map, so
// every vector touches each bank once.
module agt_perm_auto_addr
  import agt_pkg::*;
  import agt_perm_auto_pkg::*;
(
    input  kind_e          kind_i,
    input  agt_logn_t      log_n_i,
    input  agt_row_t       base_i,
    input  index_t         index_i,
    output agt_bank_addr_t addr_o,
    output agt_rot_t       rot_o,
    output span_t          span_o
);

  localparam int unsigned RUN_W = BANK_IDX_W + 2;

  // Column A and B run in the small build only, and the full build keeps
  // these shifts in range
  localparam int unsigned GROUP_SHIFT = (BANKS == 16) ? RUN_W : 0;
  localparam int unsigned GROUP_SPAN_SHIFT = (BANKS == 16) ? 2 * RUN_W : 0;

  logic   [3:0] rows_log;
  logic   [1:0] log_g;
  logic   [1:0] log_t;
  index_t       group_mask;
  index_t       run;
  index_t       column;
  index_t       block;
  index_t       rows_mask;
  index_t       turn_mask;

  assign rows_log   = log_rows(log_n_i);
  assign log_g      = pass_log_g(kind_i, log_n_i);
  assign log_t      = 2'(log_n_i - 5'd12);
  assign rows_mask  = index_t'((9'd1 << rows_log) - 9'd1);
  assign turn_mask  = (index_t'(1) << log_t) - index_t'(1);
  assign group_mask = (index_t'(1) << log_g) - index_t'(1);

  // Pattern fields
  always_comb begin
    run    = '0;
    column = '0;
    block  = '0;
    rot_o  = '0;
    span_o = '0;
    case (kind_i)
      KIND_ROW: begin
        rot_o  = agt_row_skew(agt_row_t'(index_i));
        span_o = span_t'(index_i) << LANE_W;
      end
      KIND_COLUMN: begin
        if (log_g == 2'd0) begin
          rot_o  = agt_rot_t'(index_i);
          span_o = span_t'(index_i) << 2;
        end else begin
          run    = index_i & group_mask;
          column = index_i >> log_g;
          rot_o  = agt_rot_t'(column + run);
          span_o = span_t'(column) << 2;
        end
      end
      KIND_COLUMN_B: begin
        run    = index_t'(index_i[1:0]);
        column = index_t'(index_i[2+:BANK_IDX_W]);
        block  = index_i >> GROUP_SHIFT;
        rot_o  = agt_rot_t'(column + run + 8'd5 * block);
        span_o = (span_t'(block) << GROUP_SPAN_SHIFT) | (span_t'(column) << 2);
      end
      default: begin
        column = index_i & turn_mask;
        block  = index_i >> log_t;
        rot_o  = agt_rot_t'(column) + agt_row_skew(agt_row_t'(block));
        span_o = (span_t'(block) << RUN_W) | (span_t'(column) << 2);
      end
    endcase
  end

  // Row of each bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    agt_rot_t lane;
    index_t   lane_index;
    index_t   column_row;
    index_t   turn;
    agt_row_t offset;

    assign lane = agt_rot_t'(b) - rot_o;
    assign lane_index = index_t'(lane);
    assign column_row = lane_index & rows_mask;
    assign turn = lane_index & turn_mask;

    always_comb begin
      case (kind_i)
        KIND_ROW: offset = agt_row_t'(index_i);
        KIND_COLUMN: begin
          if (log_g == 2'd0) begin
            offset = agt_row_t'(column_row);
          end else begin
            offset = (agt_row_t'(run) << BANK_IDX_W) + agt_row_t'(lane);
          end
        end
        KIND_COLUMN_B: begin
          offset = (agt_row_t'(block) << RUN_W) + (agt_row_t'(run) << BANK_IDX_W)
              + agt_row_t'(lane);
        end
        default:  offset = agt_row_t'(block) + (agt_row_t'(turn) << RUN_W);
      endcase
    end

    assign addr_o[b] = base_i + offset;
  end

endmodule
