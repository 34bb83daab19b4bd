// Delivery checker of agt_strm's landing slots to the load streams
module agt_strm_deliver_check
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic    [  PORTS-1:0][STREAMS-1:0] dm_slot_valid_i,
    input rslot_t  [  PORTS-1:0]              dm_slot_i,
    input logic    [STREAMS-1:0]              sweep_i,
    input logic    [  PORTS-1:0][ RSLOTS-1:0] landed_i,
    input logic    [  PORTS-1:0]              ur_en_i,
    input rslot_t                             ur_slot_i,
    input stream_t                            read_stream_i,
    input logic    [  PORTS-1:0]              free_valid_i,
    input rslot_t                             free_slot_i
);

  logic [PORTS-1:0][RSLOTS-1:0] held_q;
  stream_t [PORTS-1:0][RSLOTS-1:0] holder_q;
  stream_t [PORTS-1:0] handed_stream;

  always_comb begin
    handed_stream = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        if (dm_slot_valid_i[p][stream]) begin
          handed_stream[p] = stream_t'(stream);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      holder_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned i = 0; i < RSLOTS; i++) begin
          if (held_q[p][i] && (sweep_i[holder_q[p][i]] ||
                               (free_valid_i[p] && free_slot_i == rslot_t'(i)))) begin
            held_q[p][i] <= 1'b0;
          end
          if ((|dm_slot_valid_i[p]) && dm_slot_i[p] == rslot_t'(i)) begin
            held_q[p][i]   <= 1'b1;
            holder_q[p][i] <= handed_stream[p];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_port_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     |dm_slot_valid_i[p] |-> !held_q[p][dm_slot_i[p]])
    else $error("agt_strm_deliver_check port %0d slot %0d handed while held", p, dm_slot_i[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ur_en_i[p] |-> held_q[p][ur_slot_i] && landed_i[p][ur_slot_i] &&
                     holder_q[p][ur_slot_i] == read_stream_i)
    else
      $error(
          "agt_strm_deliver_check port %0d slot %0d read for stream %0d, which does not hold it",
          p,
          ur_slot_i,
          read_stream_i
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     free_valid_i[p] |-> held_q[p][free_slot_i] &&
                     holder_q[p][free_slot_i] == read_stream_i)
    else
      $error(
          "agt_strm_deliver_check port %0d slot %0d freed twice or by another stream",
          p,
          free_slot_i
      );
  end
`endif

endmodule
