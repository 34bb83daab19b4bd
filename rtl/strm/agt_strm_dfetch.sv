// Descriptor fetch
//
// Single-beat reads of 64-byte descriptors, up to DF_ENTRIES in flight, each
// with its own ARID above the landing slots. Reads are issued and answered in
// request order, because a context's descriptors must come back in ring order.
// The data goes straight to a holding register and never meets the landing
// slots or the prefetcher.
module agt_strm_dfetch
  import agt_pkg::*;
  import agt_strm_pkg::*;
#(
    parameter type req_t = agt_dfetch_req_t,
    parameter type rsp_t = agt_dfetch_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  req_t                    req_i,
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output rsp_t                    rsp_o,
    // Read address per port
    output logic        [PORTS-1:0] ar_valid_o,
    input  logic        [PORTS-1:0] ar_ready_i,
    output agt_axi_ax_t             ar_o,
    // Read data of every port, already filtered by ID
    input  logic        [PORTS-1:0] r_valid_i,
    input  agt_axi_r_t  [PORTS-1:0] r_i
);

  localparam int unsigned CNT_W = $clog2(DF_ENTRIES + 1);

  agt_ctx_t [DF_ENTRIES-1:0] ctx_q;
  agt_addr_t [DF_ENTRIES-1:0] addr_q;
  logic [DF_ENTRIES-1:0][AXI_DATA_W-1:0] data_q;
  logic [DF_ENTRIES-1:0] err_q;
  logic [DF_ENTRIES-1:0] landed_q;
  logic [DF_W-1:0] alloc_ptr_q;
  logic [DF_W-1:0] issue_ptr_q;
  logic [DF_W-1:0] rsp_ptr_q;
  logic [CNT_W-1:0] used_q;
  logic [CNT_W-1:0] unissued_q;
  logic req_fire;
  logic issue_fire;
  logic rsp_fire;

  assign req_ready_o = (used_q != CNT_W'(DF_ENTRIES));
  assign req_fire = req_valid_i && req_ready_o;

  // Read address of the oldest unissued entry
  port_t issue_port;

  assign issue_port = blk_port(blk_t'(addr_q[issue_ptr_q] >> BLOCK_SHIFT));
  assign ar_o = '{
          id: AXI_ID_W'(RSLOTS) + AXI_ID_W'(issue_ptr_q),
          addr: addr_q[issue_ptr_q],
          len: 8'd0,
          size: 3'd6,
          burst: AXI_BURST_INCR,
          default: '0
      };

  always_comb begin
    ar_valid_o = '0;
    if (unissued_q != '0) begin
      ar_valid_o[issue_port] = 1'b1;
    end
  end
  assign issue_fire = |(ar_valid_o & ar_ready_i);

  // Responses in request order
  assign rsp_valid_o = (used_q != unissued_q) && landed_q[rsp_ptr_q];
  assign rsp_o = '{ctx: ctx_q[rsp_ptr_q], desc: data_q[rsp_ptr_q], err: err_q[rsp_ptr_q]};
  assign rsp_fire = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      issue_ptr_q <= '0;
      rsp_ptr_q <= '0;
      used_q <= '0;
      unissued_q <= '0;
      landed_q <= '0;
    end else begin
      if (req_fire) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        landed_q[alloc_ptr_q] <= 1'b0;
      end
      if (issue_fire) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (rsp_fire) begin
        rsp_ptr_q <= rsp_ptr_q + 1'b1;
      end
      used_q <= used_q + CNT_W'(req_fire) - CNT_W'(rsp_fire);
      unissued_q <= unissued_q + CNT_W'(req_fire) - CNT_W'(issue_fire);
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (r_valid_i[p]) begin
          landed_q[DF_W'(r_i[p].id)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      ctx_q[alloc_ptr_q]  <= req_i.ctx;
      addr_q[alloc_ptr_q] <= req_i.addr;
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (r_valid_i[p]) begin
        data_q[DF_W'(r_i[p].id)] <= r_i[p].data;
        err_q[DF_W'(r_i[p].id)]  <= r_i[p].resp[1];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("agt_strm_dfetch request dropped or changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("agt_strm_dfetch response changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o != '0 && (ar_valid_o & ar_ready_i) == '0 |=>
                   $stable(
      ar_valid_o
  ) && $stable(
      ar_o
  ))
  else $error("agt_strm_dfetch read address changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) unissued_q <= used_q)
  else $error("agt_strm_dfetch issued more reads than it holds");
  for (genvar p = 0; p < PORTS; p++) begin : g_r_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i[p] |-> r_i[p].last)
    else $error("agt_strm_dfetch descriptor read longer than one beat");
  end
`endif

endmodule
