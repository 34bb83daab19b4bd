// Miter of agt_csr_ctx against its copy agt_csr_ctx_mutant
//
// Both copies share every input, and the first step is in reset. The mutants
// change the reset value of one sampled context state flop. agt_csr takes
// ram_rdata_o only in APB_RAM_DATA, the cycle after a RAM read, and every RAM
// read loads the sampled state first, so we compare ram_rdata_o and the
// sampled state only in the cycle after a read. Every other output and
// register is compared in every cycle, which makes the proof 1-inductive.
// The RAMs have no reset and start equal in both copies.
module agt_csr_ctx_miter
  import agt_pkg::*;
#(
    localparam type ring_idx_t = logic [RING_IDX_W-1:0]
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  access_valid_i,
    input logic                                  access_write_i,
    input agt_ctx_t                              access_ctx_i,
    input logic           [                 5:0] access_offset_i,
    input logic           [      APB_DATA_W-1:0] access_wdata_i,
    input logic                                  ram_read_i,
    input agt_ctx_state_t [AGT_CFG.contexts-1:0] ctx_state_i,
    input ring_idx_t      [AGT_CFG.contexts-1:0] ctx_tail_i,
    input logic                                  ctx_event_valid_i,
    input agt_ctx_event_t                        ctx_event_i
);

  typedef struct packed {
    logic access_err;
    logic access_ram;
    logic [APB_DATA_W-1:0] access_rdata;
    logic ram_read_ready;
    agt_ctx_cfg_t [AGT_CFG.contexts-1:0] ctx_cfg;
    logic doorbell_valid;
    agt_doorbell_t doorbell;
    logic kill_valid;
    agt_ctx_t kill_ctx;
    logic clear_valid;
    agt_ctx_t clear_ctx;
    logic [AGT_CFG.contexts-1:0] ctx_irq;
  } outputs_t;

  outputs_t out_orig;
  outputs_t out_mutant;
  logic [APB_DATA_W-1:0] rdata_orig;
  logic [APB_DATA_W-1:0] rdata_mutant;

  agt_csr_ctx u_orig (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_valid_i   (access_valid_i),
      .access_write_i   (access_write_i),
      .access_ctx_i     (access_ctx_i),
      .access_offset_i  (access_offset_i),
      .access_wdata_i   (access_wdata_i),
      .access_err_o     (out_orig.access_err),
      .access_ram_o     (out_orig.access_ram),
      .access_rdata_o   (out_orig.access_rdata),
      .ram_read_ready_o (out_orig.ram_read_ready),
      .ram_read_i       (ram_read_i),
      .ram_rdata_o      (rdata_orig),
      .ctx_state_i      (ctx_state_i),
      .ctx_tail_i       (ctx_tail_i),
      .ctx_event_valid_i(ctx_event_valid_i),
      .ctx_event_i      (ctx_event_i),
      .ctx_cfg_o        (out_orig.ctx_cfg),
      .doorbell_valid_o (out_orig.doorbell_valid),
      .doorbell_o       (out_orig.doorbell),
      .kill_valid_o     (out_orig.kill_valid),
      .kill_ctx_o       (out_orig.kill_ctx),
      .clear_valid_o    (out_orig.clear_valid),
      .clear_ctx_o      (out_orig.clear_ctx),
      .ctx_irq_o        (out_orig.ctx_irq)
  );

  agt_csr_ctx_mutant u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_valid_i   (access_valid_i),
      .access_write_i   (access_write_i),
      .access_ctx_i     (access_ctx_i),
      .access_offset_i  (access_offset_i),
      .access_wdata_i   (access_wdata_i),
      .access_err_o     (out_mutant.access_err),
      .access_ram_o     (out_mutant.access_ram),
      .access_rdata_o   (out_mutant.access_rdata),
      .ram_read_ready_o (out_mutant.ram_read_ready),
      .ram_read_i       (ram_read_i),
      .ram_rdata_o      (rdata_mutant),
      .ctx_state_i      (ctx_state_i),
      .ctx_tail_i       (ctx_tail_i),
      .ctx_event_valid_i(ctx_event_valid_i),
      .ctx_event_i      (ctx_event_i),
      .ctx_cfg_o        (out_mutant.ctx_cfg),
      .doorbell_valid_o (out_mutant.doorbell_valid),
      .doorbell_o       (out_mutant.doorbell),
      .kill_valid_o     (out_mutant.kill_valid),
      .kill_ctx_o       (out_mutant.kill_ctx),
      .clear_valid_o    (out_mutant.clear_valid),
      .clear_ctx_o      (out_mutant.clear_ctx),
      .ctx_irq_o        (out_mutant.ctx_irq)
  );

  // RAM read of the previous cycle
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= u_orig.ram_read;
    end
  end

  // Registers with a reset, the sampled state aside
  logic reset_state_equal;

  assign reset_state_equal =
      (u_orig.ring_base_q == u_mutant.ring_base_q) &&
      (u_orig.ring_log2_q == u_mutant.ring_log2_q) &&
      (u_orig.enable_q == u_mutant.enable_q) &&
      (u_orig.bind_q == u_mutant.bind_q) &&
      (u_orig.irq_enable_q == u_mutant.irq_enable_q) &&
      (u_orig.irq_status_q == u_mutant.irq_status_q) &&
      (u_orig.count_valid_q == u_mutant.count_valid_q) &&
      (u_orig.count_read_q == u_mutant.count_read_q) &&
      (u_orig.count_ctx_q == u_mutant.count_ctx_q) &&
      (u_orig.count_write_q == u_mutant.count_write_q) &&
      (u_orig.count_write_ctx_q == u_mutant.count_write_ctx_q) &&
      (u_orig.count_write_data_q == u_mutant.count_write_data_q) &&
      (u_orig.sel_tail_q == u_mutant.sel_tail_q) &&
      (u_orig.doorbell_valid_o == u_mutant.doorbell_valid_o) &&
      (u_orig.doorbell_o == u_mutant.doorbell_o) &&
      (u_orig.kill_valid_o == u_mutant.kill_valid_o) &&
      (u_orig.kill_ctx_o == u_mutant.kill_ctx_o) &&
      (u_orig.clear_valid_o == u_mutant.clear_valid_o) &&
      (u_orig.clear_ctx_o == u_mutant.clear_ctx_o);

  // Sampled context state
  logic sample_equal;

  assign sample_equal =
      (u_orig.sel_busy_q == u_mutant.sel_busy_q) &&
      (u_orig.sel_faulted_q == u_mutant.sel_faulted_q) &&
      (u_orig.sel_killing_q == u_mutant.sel_killing_q);

  // Registers without a reset
  logic data_state_equal;

  assign data_state_equal =
      (u_orig.u_fault_ram.mem == u_mutant.u_fault_ram.mem) &&
      (u_orig.u_fault_ram.rd_data_o == u_mutant.u_fault_ram.rd_data_o) &&
      (u_orig.u_count_ram.mem == u_mutant.u_count_ram.mem) &&
      (u_orig.u_count_ram.rd_data_o == u_mutant.u_count_ram.rd_data_o);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (data_state_equal);
    end
  end

  assert property (@(posedge clk_i) out_orig == out_mutant);
  assert property (@(posedge clk_i) !read_q || rdata_orig == rdata_mutant);
  assert property (@(posedge clk_i) !read_q || sample_equal);
  assert property (@(posedge clk_i) reset_state_equal);
  assert property (@(posedge clk_i) data_state_equal);

endmodule
