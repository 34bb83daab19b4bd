// Delivery checker of agt_strm's landing slots to the load and pass read streams
module agt_strm_deliver_check
  import agt_pkg::*;
  import agt_strm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic     [     PORTS-1:0][  REQS-1:0] dm_slot_valid_i,
    input rslot_t   [     PORTS-1:0]             dm_slot_i,
    input logic     [      REQS-1:0]             sweep_i,
    input logic     [     PORTS-1:0][RSLOTS-1:0] landed_i,
    input logic     [     PORTS-1:0]             ur_en_i,
    input rslot_t   [     PORTS-1:0]             ur_slot_i,
    input logic     [     PORTS-1:0]             free_valid_i,
    input rslot_t   [     PORTS-1:0]             free_slot_i,
    // Reader of each port, the unpacker or a pull port
    input stream_t                               unpack_stream_i,
    input logic     [     PORTS-1:0]             pull_grant_a_i,
    input logic     [     PORTS-1:0]             pull_grant_b_i,
    input rstream_t [PULL_PORTS-1:0]             pull_engine_i
);

  logic [PORTS-1:0][RSLOTS-1:0] held_q;
  owner_t [PORTS-1:0][RSLOTS-1:0] holder_q;
  owner_t [PORTS-1:0] handed_stream;
  owner_t [PORTS-1:0] reader;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      handed_stream[p] = '0;
      for (int unsigned stream = 0; stream < REQS; stream++) begin
        if (dm_slot_valid_i[p][stream]) begin
          handed_stream[p] = owner_t'(stream);
        end
      end
      if (pull_grant_a_i[p]) begin
        reader[p] = owner_t'(STREAMS + 32'(pull_engine_i[0]));
      end else if (pull_grant_b_i[p]) begin
        reader[p] = owner_t'(STREAMS + 32'(pull_engine_i[1]));
      end else begin
        reader[p] = owner_t'(unpack_stream_i);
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
                               (free_valid_i[p] && free_slot_i[p] == rslot_t'(i)))) begin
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
                     ur_en_i[p] |-> held_q[p][ur_slot_i[p]] && landed_i[p][ur_slot_i[p]] &&
                     holder_q[p][ur_slot_i[p]] == reader[p])
    else
      $error(
          "agt_strm_deliver_check port %0d slot %0d read for stream %0d, which does not hold it",
          p,
          ur_slot_i[p],
          reader[p]
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     free_valid_i[p] |-> ur_en_i[p] && free_slot_i[p] == ur_slot_i[p])
    else
      $error(
          "agt_strm_deliver_check port %0d slot %0d freed without its last read", p, free_slot_i[p]
      );
  end
`endif

endmodule
