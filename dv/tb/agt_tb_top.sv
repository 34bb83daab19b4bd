// Testbench wrapper: agt_top with its struct ports flattened for cocotbext-axi and -apb

// Flat ports of AXI master n
`define AGT_TB_AXI_PORTS(n) \
    output logic [AXI_ID_W-1:0] m``n``_axi_awid,     \
    output logic [AXI_ADDR_W-1:0] m``n``_axi_awaddr, \
    output logic [7:0] m``n``_axi_awlen,             \
    output logic [2:0] m``n``_axi_awsize,            \
    output logic [1:0] m``n``_axi_awburst,           \
    output logic m``n``_axi_awlock,                  \
    output logic [3:0] m``n``_axi_awcache,           \
    output logic [2:0] m``n``_axi_awprot,            \
    output logic [3:0] m``n``_axi_awqos,             \
    output logic m``n``_axi_awvalid,                 \
    input logic m``n``_axi_awready,                  \
    output logic [AXI_ID_W-1:0] m``n``_axi_arid,     \
    output logic [AXI_ADDR_W-1:0] m``n``_axi_araddr, \
    output logic [7:0] m``n``_axi_arlen,             \
    output logic [2:0] m``n``_axi_arsize,            \
    output logic [1:0] m``n``_axi_arburst,           \
    output logic m``n``_axi_arlock,                  \
    output logic [3:0] m``n``_axi_arcache,           \
    output logic [2:0] m``n``_axi_arprot,            \
    output logic [3:0] m``n``_axi_arqos,             \
    output logic m``n``_axi_arvalid,                 \
    input logic m``n``_axi_arready,                  \
    output logic [AXI_DATA_W-1:0] m``n``_axi_wdata,  \
    output logic [AXI_STRB_W-1:0] m``n``_axi_wstrb,  \
    output logic m``n``_axi_wlast,                   \
    output logic m``n``_axi_wvalid,                  \
    input logic m``n``_axi_wready,                   \
    input logic [AXI_ID_W-1:0] m``n``_axi_bid,       \
    input logic [1:0] m``n``_axi_bresp,              \
    input logic m``n``_axi_bvalid,                   \
    output logic m``n``_axi_bready,                  \
    input logic [AXI_ID_W-1:0] m``n``_axi_rid,       \
    input logic [AXI_DATA_W-1:0] m``n``_axi_rdata,   \
    input logic [1:0] m``n``_axi_rresp,              \
    input logic m``n``_axi_rlast,                    \
    input logic m``n``_axi_rvalid,                   \
    output logic m``n``_axi_rready,

// Struct fields of AXI master n to and from its flat ports
`define AGT_TB_AXI_WIRES(n) \
  assign m``n``_axi_awid = port_req[n].aw.id;       \
  assign m``n``_axi_awaddr = port_req[n].aw.addr;   \
  assign m``n``_axi_awlen = port_req[n].aw.len;     \
  assign m``n``_axi_awsize = port_req[n].aw.size;   \
  assign m``n``_axi_awburst = port_req[n].aw.burst; \
  assign m``n``_axi_awlock = port_req[n].aw.lock;   \
  assign m``n``_axi_awcache = port_req[n].aw.cache; \
  assign m``n``_axi_awprot = port_req[n].aw.prot;   \
  assign m``n``_axi_awqos = port_req[n].aw.qos;     \
  assign m``n``_axi_awvalid = port_req[n].aw_valid; \
  assign port_rsp[n].aw_ready = m``n``_axi_awready; \
  assign m``n``_axi_arid = port_req[n].ar.id;       \
  assign m``n``_axi_araddr = port_req[n].ar.addr;   \
  assign m``n``_axi_arlen = port_req[n].ar.len;     \
  assign m``n``_axi_arsize = port_req[n].ar.size;   \
  assign m``n``_axi_arburst = port_req[n].ar.burst; \
  assign m``n``_axi_arlock = port_req[n].ar.lock;   \
  assign m``n``_axi_arcache = port_req[n].ar.cache; \
  assign m``n``_axi_arprot = port_req[n].ar.prot;   \
  assign m``n``_axi_arqos = port_req[n].ar.qos;     \
  assign m``n``_axi_arvalid = port_req[n].ar_valid; \
  assign port_rsp[n].ar_ready = m``n``_axi_arready; \
  assign m``n``_axi_wdata = port_req[n].w.data;     \
  assign m``n``_axi_wstrb = port_req[n].w.strb;     \
  assign m``n``_axi_wlast = port_req[n].w.last;     \
  assign m``n``_axi_wvalid = port_req[n].w_valid;   \
  assign port_rsp[n].w_ready = m``n``_axi_wready;   \
  assign port_rsp[n].b.id = m``n``_axi_bid;         \
  assign port_rsp[n].b.resp = m``n``_axi_bresp;     \
  assign port_rsp[n].b_valid = m``n``_axi_bvalid;   \
  assign m``n``_axi_bready = port_req[n].b_ready;   \
  assign port_rsp[n].r.id = m``n``_axi_rid;         \
  assign port_rsp[n].r.data = m``n``_axi_rdata;     \
  assign port_rsp[n].r.resp = m``n``_axi_rresp;     \
  assign port_rsp[n].r.last = m``n``_axi_rlast;     \
  assign port_rsp[n].r_valid = m``n``_axi_rvalid;   \
  assign m``n``_axi_rready = port_req[n].r_ready;

module agt_tb_top
  import agt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W / 8-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    `AGT_TB_AXI_PORTS(0)
    `AGT_TB_AXI_PORTS(1)
    `AGT_TB_AXI_PORTS(2)
    `AGT_TB_AXI_PORTS(3)
    output logic [AGT_CFG.contexts-1:0] ctx_irq_o,
    output logic global_irq_o,
    input logic tb_ecc_arm_i,
    input logic tb_bounds_arm_i,
    input logic [CTX_W-1:0] tb_fault_ctx_i,
    output logic tb_ecc_fired_o,
    output logic tb_bounds_fired_o,
    input logic tb_ecc_read_arm_i,
    input logic [2:0] tb_ecc_read_client_i,
    input logic [31:0] tb_ecc_read_at_i,
    output logic [31:0] tb_ecc_reads_o,
    output logic tb_ecc_read_fired_o,
    output logic [1:0] tb_bconv_groups_o,
    output logic [1:0] tb_bconv_banks_o,
    input logic tb_ecc_single_i,
    input logic [7:0] tb_ecc_bit_i,
    input logic tb_ecc_both_i,
    input logic tb_ecc_split_i,
    input logic [7:0] tb_ecc_read_span_i,
    output logic [31:0] tb_idle_reads_o
);

  localparam int unsigned WrapperPorts = 4;

  agt_apb_req_t apb_req;
  agt_apb_rsp_t apb_rsp;
  agt_axi_req_t [AGT_CFG.axi_ports-1:0] axi_req;
  agt_axi_rsp_t [AGT_CFG.axi_ports-1:0] axi_rsp;
  agt_axi_req_t [WrapperPorts-1:0] port_req;
  // The small build leaves the responses of ports 1 to 3 unread
  /* verilator lint_off UNUSEDSIGNAL */
  agt_axi_rsp_t [WrapperPorts-1:0] port_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB
  assign apb_req.psel = apb_psel;
  assign apb_req.penable = apb_penable;
  assign apb_req.pwrite = apb_pwrite;
  assign apb_req.paddr = apb_paddr;
  assign apb_req.pwdata = apb_pwdata;
  assign apb_req.pstrb = apb_pstrb;
  assign apb_req.pprot = apb_pprot;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pready = apb_rsp.pready;
  assign apb_pslverr = apb_rsp.pslverr;

  // Ports the build lacks stay idle
  for (genvar port = 0; port < WrapperPorts; port++) begin : g_port
    if (port < AGT_CFG.axi_ports) begin : g_used
      assign port_req[port] = axi_req[port];
      assign axi_rsp[port]  = port_rsp[port];
    end else begin : g_idle
      assign port_req[port] = '0;
    end
  end

  // Ports 0 to 3
  `AGT_TB_AXI_WIRES(0)
  `AGT_TB_AXI_WIRES(1)
  `AGT_TB_AXI_WIRES(2)
  `AGT_TB_AXI_WIRES(3)

  agt_top u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .ctx_irq_o   (ctx_irq_o),
      .global_irq_o(global_irq_o)
  );

`ifdef AGT_NETLIST
  // A synthesized netlist has none of the internal signals that the hooks and
  // probes below reach, so its hooks never fire
  assign tb_ecc_fired_o = 1'b0;
  assign tb_bounds_fired_o = 1'b0;
  assign tb_ecc_reads_o = '0;
  assign tb_ecc_read_fired_o = 1'b0;
  assign tb_bconv_groups_o = '0;
  assign tb_bconv_banks_o = '0;
  assign tb_idle_reads_o = '0;

  logic unused_hook_inputs;
  assign unused_hook_inputs = ^{tb_ecc_arm_i, tb_bounds_arm_i, tb_fault_ctx_i, tb_ecc_read_arm_i,
                                tb_ecc_read_client_i, tb_ecc_read_at_i, tb_ecc_single_i,
                                tb_ecc_bit_i, tb_ecc_both_i, tb_ecc_split_i, tb_ecc_read_span_i};
`else
  // Fault injection, active only with the plusarg agt_fault_hooks
  //
  // The hooks change state the way an upset would and leave the design's logic
  // alone. The ECC hook flips two bits of the bank 0 word that the armed
  // context's job has just written to the scratchpad, or only bit tb_ecc_bit_i
  // while tb_ecc_single_i is set. The bounds hook empties the
  // partition register of the armed context's job, so its next access is out of
  // bounds. Both write into the design's registers from here, which Verilator
  // accepts with a multiple-driver warning.
  localparam int unsigned HookJobs = AGT_CFG.job_slots;
  localparam logic [CODE_W-1:0] EccFlip = CODE_W'(3);

  logic [CODE_W-1:0] ecc_mask;
  logic [CODE_W-1:0] ecc_mask_bank1;
  assign ecc_mask = tb_ecc_single_i ? CODE_W'(1) << tb_ecc_bit_i : EccFlip;
  assign ecc_mask_bank1 = tb_ecc_split_i ? EccFlip : ecc_mask;

  logic hooks_on;
  logic [HookJobs-1:0] hook_live_q;
  agt_ctx_t [HookJobs-1:0] hook_ctx_q;
  logic [HookJobs-1:0] hook_victim;
  logic ecc_flip_q;
  agt_row_t ecc_row_q;

  initial hooks_on = $test$plusargs("agt_fault_hooks");

  // Measurement probes, prefetch events and the key-switch phase
  logic [63:0] pf_issued;
  logic [63:0] pf_claimed;
  logic [63:0] pf_dropped;
  logic [7:0] pf_degree_max;
  logic [7:0] ksw_phase;
  logic [HookJobs-1:0][7:0] ksw_phase_job;

  for (genvar j = 0; j < HookJobs; j++) begin : g_ksw_probe
    assign ksw_phase_job[j] = u_top.u_cmd.g_seq[j].u_seq.u_ksw.phase_code_q;
  end

  always_comb begin
    ksw_phase = 8'h07;
    for (int unsigned j = 0; j < HookJobs; j++) begin
      if (ksw_phase_job[j][2:0] != 3'd7) begin
        ksw_phase = ksw_phase_job[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_issued <= '0;
      pf_claimed <= '0;
      pf_dropped <= '0;
      pf_degree_max <= '0;
    end else begin
      pf_issued  <= pf_issued + 64'($countones(u_top.u_strm.pf_issue_evt));
      pf_claimed <= pf_claimed + 64'($countones(u_top.u_strm.pf_claim_evt));
      pf_dropped <= pf_dropped + 64'($countones(u_top.u_strm.pf_drop_evt));
      if (8'(u_top.u_strm.pf_hit_degree) > pf_degree_max) begin
        pf_degree_max <= 8'(u_top.u_strm.pf_hit_degree);
      end
    end
  end

  // Unit boundary counts for the overlap measurements. Units are, in order,
  // agt_strm loads and stores, agt_ntt, agt_alu, agt_perm and agt_bconv.
  localparam int unsigned ProbeUnits = 5;

  logic [ProbeUnits-1:0][SEQS-1:0] probe_task_valid;
  logic [ProbeUnits-1:0][SEQS-1:0] probe_task_ready;
  logic [ProbeUnits-1:0] probe_done;
  logic [ProbeUnits-1:0][SEQS-1:0][31:0] unit_wait;
  logic [ProbeUnits-1:0][SEQS-1:0][31:0] unit_tasks;
  logic [ProbeUnits-1:0][31:0] unit_held;
  logic [ProbeUnits-1:0][15:0] unit_inflight;
  logic [HookJobs-1:0][31:0] open_wait;
  logic [31:0] open_stall;
  logic [31:0] wvec_stall;
  logic [31:0] space_wait;
  logic [SEQS-1:0][31:0] store_wait;
  logic [31:0] store_behind_pass;

  assign probe_task_valid = {u_top.bconv_task_valid, u_top.perm_task_valid, u_top.alu_task_valid,
                             u_top.ntt_task_valid, u_top.strm_task_valid};
  assign probe_task_ready = {u_top.bconv_task_ready, u_top.perm_task_ready, u_top.alu_task_ready,
                             u_top.ntt_task_ready, u_top.strm_task_ready};
  assign probe_done = {
    u_top.bconv_done_valid && u_top.bconv_done_ready,
    u_top.perm_done_valid && u_top.perm_done_ready,
    u_top.alu_done_valid && u_top.alu_done_ready,
    u_top.ntt_done_valid && u_top.ntt_done_ready,
    u_top.strm_done_valid && u_top.strm_done_ready
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait <= '0;
      unit_tasks <= '0;
      unit_held <= '0;
      unit_inflight <= '0;
      open_wait <= '0;
      open_stall <= '0;
      wvec_stall <= '0;
      space_wait <= '0;
      store_wait <= '0;
      store_behind_pass <= '0;
    end else begin
      for (int unsigned u = 0; u < ProbeUnits; u++) begin
        automatic logic [15:0] taken = '0;
        for (int unsigned s = 0; s < SEQS; s++) begin
          if (probe_task_valid[u][s] && !probe_task_ready[u][s]) begin
            unit_wait[u][s] <= unit_wait[u][s] + 32'd1;
          end
          if (probe_task_valid[u][s] && probe_task_ready[u][s]) begin
            unit_tasks[u][s] <= unit_tasks[u][s] + 32'd1;
            taken = taken + 16'd1;
          end
        end
        unit_inflight[u] <= unit_inflight[u] + taken - 16'(probe_done[u]);
        if (unit_inflight[u] != '0) begin
          unit_held[u] <= unit_held[u] + 32'd1;
        end
      end
      for (int unsigned j = 0; j < HookJobs; j++) begin
        if (u_top.u_cmd.seq_open_valid[j] && !u_top.u_cmd.seq_open_ready[j]) begin
          open_wait[j] <= open_wait[j] + 32'd1;
        end
      end
      if (u_top.stream_open_valid && !u_top.stream_open_ready) begin
        open_stall <= open_stall + 32'd1;
      end
      if (u_top.alu_stream_valid && !u_top.strm_wr_vec_ready) begin
        wvec_stall <= wvec_stall + 32'd1;
      end
      if (u_top.u_cmd.u_disp.wait_valid_q) begin
        space_wait <= space_wait + 32'd1;
      end
      for (int unsigned s = 0; s < SEQS; s++) begin
        if (u_top.u_strm.pack_valid[s]) begin
          store_wait[s] <= store_wait[s] + 32'd1;
        end
      end
      if ((u_top.u_strm.pack_valid != '0) && u_top.u_strm.u_pack.pass_q &&
          (u_top.u_strm.u_pack.state_q != 2'd0)) begin
        store_behind_pass <= store_behind_pass + 32'd1;
      end
    end
  end

  // Context of each job slot, from its stream tasks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hook_live_q <= '0;
      hook_ctx_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < SEQS; s++) begin
        if (u_top.strm_task_valid[s] && u_top.strm_task_ready[s]) begin
          hook_live_q[u_top.strm_task[s].job] <= 1'b1;
          hook_ctx_q[u_top.strm_task[s].job]  <= u_top.strm_task[s].ctx;
        end
      end
      if (u_top.job_end_valid) begin
        hook_live_q[u_top.job_end] <= 1'b0;
      end
    end
  end

  for (genvar j = 0; j < HookJobs; j++) begin : g_hook_victim
    assign hook_victim[j] = hooks_on && hook_live_q[j] && (hook_ctx_q[j] == tb_fault_ctx_i);
  end

  // Double-bit error in a stored word
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_ecc_fired_o <= 1'b0;
      ecc_flip_q <= 1'b0;
      ecc_row_q <= '0;
    end else begin
      ecc_flip_q <= 1'b0;
      if (!tb_ecc_arm_i) begin
        tb_ecc_fired_o <= 1'b0;
      end else if (!tb_ecc_fired_o && u_top.u_spad.wr_bank_en &&
                   hook_victim[u_top.u_spad.wr1_job_q]) begin
        tb_ecc_fired_o <= 1'b1;
        ecc_flip_q <= 1'b1;
        ecc_row_q <= u_top.u_spad.wr1_addr_q[0];
      end
      if (ecc_flip_q) begin
        u_top.u_spad.g_bank[0].u_bank.u_ram.mem[ecc_row_q] <=
            u_top.u_spad.g_bank[0].u_bank.u_ram.mem[ecc_row_q] ^ ecc_mask;
      end
    end
  end

  // Error in a word just before a read. While armed, the hook counts the reads
  // that one scratchpad read client makes for the armed context's job, and flips
  // the bank 0 word of read number tb_ecc_read_at_i in its handshake cycle, so the
  // bank reads the flipped word a cycle later. With tb_ecc_both_i the bank 1 word
  // of that read is flipped too, by two bits while tb_ecc_split_i is set. A span
  // above one flips that many reads in a row from read tb_ecc_read_at_i. A count
  // of zero never flips, which gives the count of a clean run.
  logic ecc_read_hit;
  logic ecc_read_flip;
  logic [31:0] ecc_read_next;
  logic [31:0] ecc_read_span;

  assign ecc_read_hit = u_top.u_spad.rd_take &&
      (32'(u_top.u_spad.rd_gnt_idx) == 32'(tb_ecc_read_client_i)) &&
      hook_victim[u_top.u_spad.rd_req.job];
  assign ecc_read_next = tb_ecc_reads_o + 32'd1;
  assign ecc_read_span = (tb_ecc_read_span_i == '0) ? 32'd1 : 32'(tb_ecc_read_span_i);
  assign ecc_read_flip = (tb_ecc_read_at_i != '0) && (ecc_read_next >= tb_ecc_read_at_i) &&
      (ecc_read_next - tb_ecc_read_at_i < ecc_read_span);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_ecc_reads_o <= '0;
      tb_ecc_read_fired_o <= 1'b0;
    end else if (!tb_ecc_read_arm_i) begin
      tb_ecc_reads_o <= '0;
      tb_ecc_read_fired_o <= 1'b0;
    end else if (ecc_read_hit) begin
      tb_ecc_reads_o <= ecc_read_next;
      if (ecc_read_flip) begin
        tb_ecc_read_fired_o <= 1'b1;
        u_top.u_spad.g_bank[0].u_bank.u_ram.mem[u_top.u_spad.rd_req.addr[0]] <=
            u_top.u_spad.g_bank[0].u_bank.u_ram.mem[u_top.u_spad.rd_req.addr[0]] ^ ecc_mask;
        if (tb_ecc_both_i) begin
          u_top.u_spad.g_bank[1].u_bank.u_ram.mem[u_top.u_spad.rd_req.addr[1]] <=
              u_top.u_spad.g_bank[1].u_bank.u_ram.mem[u_top.u_spad.rd_req.addr[1]] ^
              ecc_mask_bank1;
        end
      end
    end
  end

  // Scratchpad reads made for a job slot that has no job in flight, counted
  // from the cycle after reset whether or not the hooks are on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_idle_reads_o <= '0;
    end else if (u_top.u_spad.rd_take && !hook_live_q[u_top.u_spad.rd_req.job]) begin
      tb_idle_reads_o <= tb_idle_reads_o + 32'd1;
    end
  end

  // Conversion groups held by agt_bconv, for the stop-time test
  assign tb_bconv_banks_o = 2'($countones(u_top.u_bconv.bank_full_q));
  assign tb_bconv_groups_o = tb_bconv_banks_o + 2'(u_top.u_bconv.u_intake.closed_q);

  // Empty partition
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_bounds_fired_o <= 1'b0;
    end else if (!tb_bounds_arm_i) begin
      tb_bounds_fired_o <= 1'b0;
    end else if (!tb_bounds_fired_o && (hook_victim != '0)) begin
      tb_bounds_fired_o <= 1'b1;
      for (int unsigned j = 0; j < HookJobs; j++) begin
        if (hook_victim[j]) begin
          u_top.u_cmd.u_alloc.part_q[j].limit <= u_top.u_cmd.u_alloc.part_q[j].base;
        end
      end
    end
  end

`endif

endmodule

`undef AGT_TB_AXI_PORTS
`undef AGT_TB_AXI_WIRES
