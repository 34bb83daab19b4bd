// Context register bank of agt_csr
//
// Decodes and performs one context register access per request from the APB
// sequencer and applies the events of agt_cmd. Fields that agt_cmd needs every
// cycle are flops. The fault record and COMPLETIONS sit in small RAMs. TAIL,
// HEAD and the context state are agt_cmd's own, and agt_cmd alone decides
// whether a context is faulted, so the record here only counts while it says so.
module agt_csr_ctx
  import agt_pkg::*;
#(
    localparam type ring_idx_t = logic [RING_IDX_W-1:0]
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  access_valid_i,
    input  logic                                  access_write_i,
    input  agt_ctx_t                              access_ctx_i,
    input  logic           [                 5:0] access_offset_i,
    input  logic           [      APB_DATA_W-1:0] access_wdata_i,
    output logic                                  access_err_o,
    output logic                                  access_ram_o,
    output logic           [      APB_DATA_W-1:0] access_rdata_o,
    output logic                                  ram_read_ready_o,
    input  logic                                  ram_read_i,
    output logic           [      APB_DATA_W-1:0] ram_rdata_o,
    input  agt_ctx_state_t [AGT_CFG.contexts-1:0] ctx_state_i,
    input  ring_idx_t      [AGT_CFG.contexts-1:0] ctx_tail_i,
    input  logic                                  ctx_event_valid_i,
    input  agt_ctx_event_t                        ctx_event_i,
    output agt_ctx_cfg_t   [AGT_CFG.contexts-1:0] ctx_cfg_o,
    output logic                                  doorbell_valid_o,
    output agt_doorbell_t                         doorbell_o,
    output logic                                  kill_valid_o,
    output agt_ctx_t                              kill_ctx_o,
    output logic                                  clear_valid_o,
    output agt_ctx_t                              clear_ctx_o,
    output logic           [AGT_CFG.contexts-1:0] ctx_irq_o
);

  localparam int unsigned CONTEXTS = AGT_CFG.contexts;
  localparam int unsigned BASE_W = AXI_ADDR_W - 6;
  localparam int unsigned BASE_LO_W = 32 - 6;
  localparam int unsigned FAULT_W = 8 + AXI_ADDR_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned RING_LOG2_MAX = 12;

  localparam logic [5:0] CTX_RING_BASE_LO = 6'h00;
  localparam logic [5:0] CTX_RING_BASE_HI = 6'h04;
  localparam logic [5:0] CTX_RING_LOG2 = 6'h08;
  localparam logic [5:0] CTX_TAIL = 6'h0C;
  localparam logic [5:0] CTX_HEAD = 6'h10;
  localparam logic [5:0] CTX_BIND = 6'h14;
  localparam logic [5:0] CTX_CTRL = 6'h18;
  localparam logic [5:0] CTX_STATUS = 6'h1C;
  localparam logic [5:0] CTX_FAULT_ADDR_LO = 6'h20;
  localparam logic [5:0] CTX_FAULT_ADDR_HI = 6'h24;
  localparam logic [5:0] CTX_COMPLETIONS = 6'h28;
  localparam logic [5:0] CTX_IRQ_ENABLE = 6'h2C;
  localparam logic [5:0] CTX_IRQ_STATUS = 6'h30;

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_KILL = 1;
  localparam int unsigned CTRL_CLEAR_FAULT = 2;

  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_FAULT = 1;
  localparam int unsigned IRQ_KILLED = 2;

  typedef logic [BASE_W-1:0] base_t;
  typedef logic [IRQ_W-1:0] irq_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FAULT_W-1:0] fault_t;

  // Flop fields
  base_t [CONTEXTS-1:0] ring_base_q;
  logic [CONTEXTS-1:0][3:0] ring_log2_q;
  logic [CONTEXTS-1:0] enable_q;
  agt_slot_t [CONTEXTS-1:0] bind_q;
  irq_t [CONTEXTS-1:0] irq_enable_q;
  irq_t [CONTEXTS-1:0] irq_status_q;
  logic [CONTEXTS-1:0] count_valid_q;

  // Access decode
  agt_ctx_t ctx_sel;
  logic [5:0] offset;
  logic [31:0] wdata;
  logic [3:0] write_ring_log2;
  logic ring_locked;
  logic write_done;

  assign ctx_sel = access_ctx_i;
  assign offset = access_offset_i;
  assign wdata = access_wdata_i;
  assign write_ring_log2 = wdata[3:0];
  assign ring_locked = enable_q[ctx_sel] || ctx_state_i[ctx_sel].busy;

  always_comb begin
    access_err_o   = 1'b0;
    access_ram_o   = 1'b0;
    access_rdata_o = '0;
    unique case (offset)
      CTX_RING_BASE_LO: begin
        access_rdata_o = {ring_base_q[ctx_sel][BASE_LO_W-1:0], 6'b0};
        access_err_o   = access_write_i && ring_locked;
      end
      CTX_RING_BASE_HI: begin
        access_rdata_o = 32'(ring_base_q[ctx_sel][BASE_W-1:BASE_LO_W]);
        access_err_o   = access_write_i && ring_locked;
      end
      CTX_RING_LOG2: begin
        access_rdata_o = 32'(ring_log2_q[ctx_sel]);
        access_err_o = access_write_i && (ring_locked || write_ring_log2 == 4'd0
            || 32'(write_ring_log2) > RING_LOG2_MAX);
      end
      CTX_TAIL: begin
        access_ram_o = !access_write_i;
        access_err_o = access_write_i && ctx_state_i[ctx_sel].killing;
      end
      CTX_HEAD: begin
        access_rdata_o = 32'(ctx_state_i[ctx_sel].head);
        access_err_o   = access_write_i;
      end
      CTX_BIND: begin
        access_rdata_o = 32'(bind_q[ctx_sel]);
      end
      CTX_CTRL: begin
        access_rdata_o = 32'(enable_q[ctx_sel]);
      end
      CTX_STATUS, CTX_FAULT_ADDR_LO, CTX_FAULT_ADDR_HI, CTX_COMPLETIONS: begin
        access_ram_o = !access_write_i;
        access_err_o = access_write_i;
      end
      CTX_IRQ_ENABLE: begin
        access_rdata_o = 32'(irq_enable_q[ctx_sel]);
      end
      CTX_IRQ_STATUS: begin
        access_rdata_o = 32'(irq_status_q[ctx_sel]);
      end
      default: begin
        access_err_o = 1'b1;
      end
    endcase
    if (access_write_i || access_err_o) begin
      access_rdata_o = '0;
      access_ram_o   = 1'b0;
    end
  end

  assign write_done = access_valid_i && access_write_i && !access_err_o;

  // Events
  logic event_done;
  logic event_fault;

  assign event_done  = ctx_event_valid_i && (ctx_event_i.kind == EVENT_DONE);
  assign event_fault = ctx_event_valid_i && (ctx_event_i.kind == EVENT_FAULT);

  // RAM reads wait for a cycle in which no event arrives and no completion
  // count is written. The context state is sampled in the same cycle, so a
  // read sees the state and the records of one and the same decision of agt_cmd.
  logic count_read_q;
  logic count_write_q;
  logic ram_read;

  assign ram_read_ready_o = !ctx_event_valid_i && !count_read_q;
  assign ram_read = ram_read_i && ram_read_ready_o;

  // Context state sample
  logic sel_busy_q;
  logic sel_faulted_q;
  logic sel_killing_q;
  ring_idx_t sel_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_busy_q <= 1'b0;
      sel_faulted_q <= 1'b0;
      sel_killing_q <= 1'b0;
      sel_tail_q <= '0;
    end else if (ram_read) begin
      sel_busy_q <= ctx_state_i[ctx_sel].busy;
      sel_faulted_q <= ctx_state_i[ctx_sel].faulted;
      sel_killing_q <= ctx_state_i[ctx_sel].killing;
      sel_tail_q <= ctx_tail_i[ctx_sel];
    end
  end

  // Fault record
  fault_t fault_rd_data;

  agt_ram_1r1w #(
      .WIDTH(FAULT_W),
      .DEPTH(CONTEXTS)
  ) u_fault_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(ctx_sel),
      .rd_data_o(fault_rd_data),
      .wr_en_i  (event_fault),
      .wr_addr_i(ctx_event_i.ctx),
      .wr_data_i({ctx_event_i.cause, ctx_event_i.addr})
  );

  // Completion count, read-modify-write over two cycles
  agt_ctx_t count_ctx_q;
  agt_ctx_t count_write_ctx_q;
  count_t   count_write_data_q;
  count_t   count_rd_data;
  count_t   count_old;
  count_t   count_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_read_q <= 1'b0;
      count_ctx_q <= '0;
      count_write_q <= 1'b0;
      count_write_ctx_q <= '0;
      count_write_data_q <= '0;
    end else begin
      count_read_q <= event_done;
      count_ctx_q <= ctx_event_i.ctx;
      count_write_q <= count_read_q;
      count_write_ctx_q <= count_ctx_q;
      count_write_data_q <= count_new;
    end
  end

  // Forward the previous cycle's write, which the RAM read missed
  always_comb begin
    if (count_write_q && count_write_ctx_q == count_ctx_q) begin
      count_old = count_write_data_q;
    end else if (count_valid_q[count_ctx_q]) begin
      count_old = count_rd_data;
    end else begin
      count_old = '0;
    end
  end

  assign count_new = count_old + 1'b1;

  agt_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(CONTEXTS)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_en_i  (event_done || ram_read),
      .rd_addr_i(event_done ? ctx_event_i.ctx : ctx_sel),
      .rd_data_o(count_rd_data),
      .wr_en_i  (count_read_q),
      .wr_addr_i(count_ctx_q),
      .wr_data_i(count_new)
  );

  // RAM read data, in the cycle after the read
  fault_t fault_record;

  assign fault_record = sel_faulted_q ? fault_rd_data : '0;

  always_comb begin
    unique case (offset)
      CTX_TAIL: ram_rdata_o = 32'(sel_tail_q);
      CTX_STATUS: begin
        ram_rdata_o = {
          16'b0, fault_record[FAULT_W-1-:8], 5'b0, sel_killing_q, sel_faulted_q, sel_busy_q
        };
      end
      CTX_FAULT_ADDR_LO: ram_rdata_o = fault_record[31:0];
      CTX_FAULT_ADDR_HI: ram_rdata_o = 32'(fault_record[AXI_ADDR_W-1:32]);
      CTX_COMPLETIONS: ram_rdata_o = count_valid_q[ctx_sel] ? count_rd_data : '0;
      default: ram_rdata_o = '0;
    endcase
  end

  // Flop fields
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    logic write_here;
    logic event_here;
    irq_t irq_set;

    assign write_here = write_done && (ctx_sel == agt_ctx_t'(ctx));
    assign event_here = ctx_event_valid_i && (ctx_event_i.ctx == agt_ctx_t'(ctx));
    assign irq_set[IRQ_DONE] = event_here && (ctx_event_i.kind == EVENT_DONE);
    assign irq_set[IRQ_FAULT] = event_here && (ctx_event_i.kind == EVENT_FAULT);
    assign irq_set[IRQ_KILLED] = event_here && (ctx_event_i.kind == EVENT_KILLED);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_base_q[ctx] <= '0;
        ring_log2_q[ctx] <= 4'd1;
        enable_q[ctx] <= 1'b0;
        bind_q[ctx] <= '0;
        irq_enable_q[ctx] <= '0;
        irq_status_q[ctx] <= '0;
        count_valid_q[ctx] <= 1'b0;
      end else begin
        if (write_here && offset == CTX_RING_BASE_LO) begin
          ring_base_q[ctx][BASE_LO_W-1:0] <= wdata[31:6];
        end
        if (write_here && offset == CTX_RING_BASE_HI) begin
          ring_base_q[ctx][BASE_W-1:BASE_LO_W] <= wdata[BASE_W-BASE_LO_W-1:0];
        end
        if (write_here && offset == CTX_RING_LOG2) begin
          ring_log2_q[ctx] <= write_ring_log2;
        end
        if (write_here && offset == CTX_BIND) begin
          bind_q[ctx] <= wdata[SLOT_W-1:0];
        end
        if (write_here && offset == CTX_IRQ_ENABLE) begin
          irq_enable_q[ctx] <= wdata[IRQ_W-1:0];
        end

        // The end of a kill clears ENABLE even against a CTRL write
        if (irq_set[IRQ_KILLED]) begin
          enable_q[ctx] <= 1'b0;
        end else if (write_here && offset == CTX_CTRL) begin
          enable_q[ctx] <= wdata[CTRL_ENABLE];
        end

        // A status bit set in the cycle of its W1C stays set
        if (write_here && offset == CTX_IRQ_STATUS) begin
          irq_status_q[ctx] <= (irq_status_q[ctx] & ~wdata[IRQ_W-1:0]) | irq_set;
        end else begin
          irq_status_q[ctx] <= irq_status_q[ctx] | irq_set;
        end

        if (count_read_q && count_ctx_q == agt_ctx_t'(ctx)) begin
          count_valid_q[ctx] <= 1'b1;
        end
      end
    end

    assign ctx_cfg_o[ctx].ring_base = ring_base_q[ctx];
    assign ctx_cfg_o[ctx].ring_log2 = ring_log2_q[ctx];
    assign ctx_cfg_o[ctx].enable = enable_q[ctx];
    assign ctx_cfg_o[ctx].slot = bind_q[ctx];
    assign ctx_irq_o[ctx] = |(irq_status_q[ctx] & irq_enable_q[ctx]);
  end

  // Doorbell, kill and clear pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_valid_o <= 1'b0;
      doorbell_o <= '0;
      kill_valid_o <= 1'b0;
      kill_ctx_o <= '0;
      clear_valid_o <= 1'b0;
      clear_ctx_o <= '0;
    end else begin
      doorbell_valid_o <= write_done && (offset == CTX_TAIL);
      doorbell_o.ctx <= ctx_sel;
      doorbell_o.tail <= wdata[RING_IDX_W-1:0];
      kill_valid_o <= write_done && (offset == CTX_CTRL) && wdata[CTRL_KILL];
      kill_ctx_o <= ctx_sel;
      clear_valid_o <= write_done && (offset == CTX_CTRL) && wdata[CTRL_CLEAR_FAULT];
      clear_ctx_o <= ctx_sel;
    end
  end

`ifndef SYNTHESIS
  logic sel_killing;

  assign sel_killing = ctx_state_i[ctx_sel].killing;

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {doorbell_valid_o, kill_valid_o || clear_valid_o}
  ))
  else $error("agt_csr_ctx doorbell and control pulse together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) doorbell_valid_o |-> !$past(sel_killing))
  else $error("agt_csr_ctx doorbell for a context being killed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_read_i |-> !access_write_i && access_ram_o)
  else $error("agt_csr_ctx RAM read for a register without RAM");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(event_done && ram_read))
  else $error("agt_csr_ctx completion RAM read port taken twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctx_event_valid_i |-> 32'(ctx_event_i.ctx) < CONTEXTS
                                         && ctx_event_i.kind != 2'd3)
  else $error("agt_csr_ctx malformed context event");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   access_valid_i |-> 32'(access_ctx_i) < CONTEXTS)
  else $error("agt_csr_ctx access to a context out of range");

  // Record and fault state agree
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   event_fault |-> ctx_state_i[ctx_event_i.ctx].faulted)
  else $error("agt_csr_ctx fault event for a context that agt_cmd holds unfaulted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sel_faulted_q |-> fault_rd_data[FAULT_W-1-:8] != '0)
  else $error("agt_csr_ctx faulted context read without its fault cause");

  // A doorbell reaches the ring's TAIL two cycles after its pulse, well
  // before the next APB access can sample it
  logic doorbell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_q <= 1'b0;
    end else begin
      doorbell_q <= doorbell_valid_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_read && offset == CTX_TAIL |-> !doorbell_valid_o && !doorbell_q)
  else $error("agt_csr_ctx TAIL sampled before its doorbell reached agt_cmd");

  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  count_write_q && count_read_q && count_write_ctx_q == count_ctx_q);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_read_i && !ram_read_ready_o);
`endif

endmodule
