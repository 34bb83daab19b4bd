// APB register file, context fault records and interrupts
//
// One APB access is handled at a time. The access is latched in its access
// phase, decoded in the next cycle, and completes with a one-cycle PREADY after
// zero or more context RAM reads or parameter slot requests. The global
// registers and the parameter window live here, the context registers in
// agt_csr_ctx.
module agt_csr
  import agt_pkg::*;
#(
    parameter type apb_req_t = agt_apb_req_t,
    parameter type apb_rsp_t = agt_apb_rsp_t,
    parameter type param_req_t = agt_param_req_t,
    parameter type param_rsp_t = agt_param_rsp_t,
    localparam type ring_idx_t = logic [RING_IDX_W-1:0],
    localparam int unsigned ECC_COUNT_W = $clog2(BANKS + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  apb_req_t                              apb_req_i,
    output apb_rsp_t                              apb_rsp_o,
    output agt_ctx_cfg_t   [AGT_CFG.contexts-1:0] ctx_cfg_o,
    output logic                                  doorbell_valid_o,
    output agt_doorbell_t                         doorbell_o,
    output logic                                  kill_valid_o,
    output agt_ctx_t                              kill_ctx_o,
    output logic                                  clear_valid_o,
    output agt_ctx_t                              clear_ctx_o,
    input  agt_ctx_state_t [AGT_CFG.contexts-1:0] ctx_state_i,
    input  ring_idx_t      [AGT_CFG.contexts-1:0] ctx_tail_i,
    input  logic                                  ctx_event_valid_i,
    input  agt_ctx_event_t                        ctx_event_i,
    output logic                                  param_req_valid_o,
    input  logic                                  param_req_ready_i,
    output param_req_t                            param_req_o,
    input  logic                                  param_rsp_valid_i,
    input  param_rsp_t                            param_rsp_i,
    input  logic                                  commit_done_valid_i,
    input  agt_slot_t                             commit_done_slot_i,
    input  logic           [     ECC_COUNT_W-1:0] ecc_corrected_i,
    input  logic           [     ECC_COUNT_W-1:0] ecc_uncorrected_i,
    output agt_pf_mode_e                          pf_mode_o,
    output logic           [AGT_CFG.contexts-1:0] ctx_irq_o,
    output logic                                  global_irq_o
);

  localparam int unsigned CONTEXTS = AGT_CFG.contexts;
  localparam int unsigned SLOTS = AGT_CFG.param_slots;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned FIELD_SEL_W = 3;

  // Address map
  localparam logic [7:0] GLOBAL_ID = 8'h00;
  localparam logic [7:0] GLOBAL_VERSION = 8'h04;
  localparam logic [7:0] GLOBAL_BUILD0 = 8'h08;
  localparam logic [7:0] GLOBAL_BUILD1 = 8'h0C;
  localparam logic [7:0] GLOBAL_PF_MODE = 8'h10;
  localparam logic [7:0] GLOBAL_IRQ_STATUS = 8'h14;
  localparam logic [7:0] GLOBAL_IRQ_ENABLE = 8'h18;
  localparam logic [7:0] GLOBAL_COMMIT_DONE = 8'h1C;
  localparam logic [7:0] GLOBAL_ECC_CORRECTED = 8'h20;
  localparam logic [7:0] GLOBAL_ECC_UNCORRECTABLE = 8'h24;

  localparam logic [5:0] SLOT_LOG_N = 6'h00;
  localparam logic [5:0] SLOT_LIMBS = 6'h04;
  localparam logic [5:0] SLOT_PLAIN_T_LO = 6'h08;
  localparam logic [5:0] SLOT_PLAIN_T_HI = 6'h0C;
  localparam logic [5:0] SLOT_WIN_INDEX = 6'h10;
  localparam logic [5:0] SLOT_WIN_DATA_LO = 6'h14;
  localparam logic [5:0] SLOT_WIN_DATA_HI = 6'h18;
  localparam logic [5:0] SLOT_COMMIT = 6'h1C;
  localparam logic [5:0] SLOT_EPOCH = 6'h20;
  localparam logic [5:0] SLOT_REFCOUNT = 6'h24;
  localparam logic [5:0] SLOT_ACTIVE_LOG_N = 6'h28;
  localparam logic [5:0] SLOT_ACTIVE_LIMBS = 6'h2C;

  localparam logic [31:0] ID_VALUE = 32'h4147_5446;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD0_VALUE = {
    8'(AGT_CFG.log_n_max), 8'(AGT_CFG.axi_ports), 8'(AGT_CFG.job_slots), 8'(AGT_CFG.contexts)
  };
  localparam logic [31:0] BUILD1_VALUE = {
    8'(AGT_CFG.p_limbs), 8'(AGT_CFG.q_limbs), 16'(AGT_CFG.butterflies)
  };

  // Interrupt bits
  localparam int unsigned GIRQ_COMMIT = 0;
  localparam int unsigned GIRQ_ECC_CORRECTED = 1;
  localparam int unsigned GIRQ_ECC_UNCORRECTABLE = 2;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_RAM_READ,
    APB_RAM_DATA,
    APB_PARAM_REQ,
    APB_PARAM_WAIT,
    APB_DONE
  } apb_state_e;

  // What happens to a parameter response
  typedef enum logic [1:0] {
    PARAM_SINGLE,
    PARAM_MERGE_LO,
    PARAM_MERGE_HI,
    PARAM_STAGE
  } param_op_e;

  typedef logic [IRQ_W-1:0] irq_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t saturated_add(input count_t count,
                                           input logic [ECC_COUNT_W-1:0] words);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(words);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // APB access
  apb_state_e state_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic write_q;
  logic strb_full_q;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  // Global registers
  agt_pf_mode_e pf_mode_q;
  irq_t global_irq_status_q;
  irq_t global_irq_enable_q;
  logic [SLOTS-1:0] commit_done_q;
  count_t ecc_corrected_q;
  count_t ecc_uncorrected_q;

  // Window registers
  agt_limb_t [SLOTS-1:0] win_limb_q;
  logic [SLOTS-1:0][FIELD_SEL_W-1:0] win_field_q;
  logic [SLOTS-1:0][31:0] win_low_q;

  // Parameter request
  param_req_t param_req_q;
  param_op_e param_op_q;
  logic param_high_q;

  // Context register bank
  logic ctx_access_valid;
  logic ctx_access_err;
  logic ctx_access_ram;
  logic [APB_DATA_W-1:0] ctx_access_rdata;
  logic ctx_ram_read_ready;
  logic [APB_DATA_W-1:0] ctx_ram_rdata;

  // Address decode
  logic aligned;
  logic in_global;
  logic in_ctx;
  logic in_slot;
  logic [7:0] global_offset;
  logic [5:0] local_offset;
  agt_ctx_t ctx_sel;
  agt_slot_t slot_sel;

  assign aligned = (addr_q[1:0] == 2'b00);
  assign in_global = aligned && (addr_q[15:8] == 8'h00);
  assign in_ctx = aligned && (addr_q[15:12] == 4'h1) && (32'(addr_q[11:6]) < CONTEXTS);
  assign in_slot = aligned && (addr_q[15:12] == 4'h4) && (32'(addr_q[11:6]) < SLOTS);
  assign global_offset = addr_q[7:0];
  assign local_offset = addr_q[5:0];
  assign ctx_sel = agt_ctx_t'(addr_q[11:6]);
  assign slot_sel = agt_slot_t'(addr_q[11:6]);

  // Decode results
  typedef enum logic [1:0] {
    NEXT_DONE,
    NEXT_RAM,
    NEXT_PARAM
  } next_e;

  next_e dec_next;
  logic dec_err;
  logic [31:0] dec_rdata;
  logic dec_global_write;
  logic dec_win_index_write;
  param_req_t dec_param_req;
  param_op_e dec_param_op;
  logic dec_param_high;
  logic [1:0] write_pf_mode;
  agt_limb_t write_win_limb;
  logic [FIELD_SEL_W-1:0] write_win_field;

  assign write_pf_mode   = wdata_q[1:0];
  assign write_win_limb  = agt_limb_t'(wdata_q[6:0]);
  assign write_win_field = wdata_q[10:8];

  always_comb begin
    dec_next = NEXT_DONE;
    dec_err = 1'b0;
    dec_rdata = '0;
    dec_global_write = 1'b0;
    dec_win_index_write = 1'b0;
    dec_param_req = '0;
    dec_param_req.slot = slot_sel;
    dec_param_req.write = write_q;
    dec_param_req.data = 64'(wdata_q);
    dec_param_op = PARAM_SINGLE;
    dec_param_high = 1'b0;

    if (write_q && !strb_full_q) begin
      dec_err = 1'b1;
    end else if (in_global) begin
      unique case (global_offset)
        GLOBAL_ID: dec_rdata = ID_VALUE;
        GLOBAL_VERSION: dec_rdata = VERSION_VALUE;
        GLOBAL_BUILD0: dec_rdata = BUILD0_VALUE;
        GLOBAL_BUILD1: dec_rdata = BUILD1_VALUE;
        GLOBAL_PF_MODE: dec_rdata = 32'(pf_mode_q);
        GLOBAL_IRQ_STATUS: dec_rdata = 32'(global_irq_status_q);
        GLOBAL_IRQ_ENABLE: dec_rdata = 32'(global_irq_enable_q);
        GLOBAL_COMMIT_DONE: dec_rdata = 32'(commit_done_q);
        GLOBAL_ECC_CORRECTED: dec_rdata = ecc_corrected_q;
        GLOBAL_ECC_UNCORRECTABLE: dec_rdata = ecc_uncorrected_q;
        default: dec_err = 1'b1;
      endcase
      if (write_q) begin
        unique case (global_offset)
          GLOBAL_PF_MODE: dec_err = (write_pf_mode == 2'd3);
          GLOBAL_IRQ_STATUS, GLOBAL_IRQ_ENABLE, GLOBAL_COMMIT_DONE, GLOBAL_ECC_CORRECTED,
              GLOBAL_ECC_UNCORRECTABLE: begin
          end
          default: dec_err = 1'b1;
        endcase
        dec_global_write = !dec_err;
      end
    end else if (in_ctx) begin
      dec_err   = ctx_access_err;
      dec_rdata = ctx_access_rdata;
      dec_next  = ctx_access_ram ? NEXT_RAM : NEXT_DONE;
    end else if (in_slot) begin
      dec_next = NEXT_PARAM;
      unique case (local_offset)
        SLOT_LOG_N: begin
          dec_param_req.kind = PKIND_LOG_N;
        end
        SLOT_LIMBS: begin
          dec_param_req.kind = PKIND_LIMBS;
        end
        SLOT_PLAIN_T_LO: begin
          dec_param_req.kind = PKIND_PLAIN_T;
          dec_param_req.write = 1'b0;
          dec_param_op = write_q ? PARAM_MERGE_LO : PARAM_SINGLE;
        end
        SLOT_PLAIN_T_HI: begin
          dec_param_req.kind = PKIND_PLAIN_T;
          dec_param_req.write = 1'b0;
          dec_param_op = write_q ? PARAM_MERGE_HI : PARAM_SINGLE;
          dec_param_high = 1'b1;
        end
        SLOT_WIN_INDEX: begin
          dec_next = NEXT_DONE;
          dec_rdata = {21'b0, win_field_q[slot_sel], 1'b0, 7'(win_limb_q[slot_sel])};
          dec_err = write_q && ((32'(wdata_q[6:0]) >= LIMBS_MAX) || (write_win_field > 3'd4));
          dec_win_index_write = write_q && !dec_err;
        end
        SLOT_WIN_DATA_LO: begin
          dec_param_req.kind = agt_param_kind_e'(4'(win_field_q[slot_sel]));
          dec_param_req.limb = win_limb_q[slot_sel];
          if (write_q) begin
            dec_param_req.kind  = PKIND_COMMIT;
            dec_param_req.write = 1'b0;
            dec_param_op        = PARAM_STAGE;
          end
        end
        SLOT_WIN_DATA_HI: begin
          dec_param_req.kind = agt_param_kind_e'(4'(win_field_q[slot_sel]));
          dec_param_req.limb = win_limb_q[slot_sel];
          dec_param_req.data = {wdata_q, win_low_q[slot_sel]};
          dec_param_high = 1'b1;
        end
        SLOT_COMMIT: begin
          dec_param_req.kind = PKIND_COMMIT;
        end
        SLOT_EPOCH: begin
          dec_param_req.kind = PKIND_EPOCH;
          dec_err = write_q;
        end
        SLOT_REFCOUNT: begin
          dec_param_req.kind = PKIND_REFCOUNT;
          dec_err = write_q;
        end
        SLOT_ACTIVE_LOG_N: begin
          dec_param_req.kind = PKIND_LOG_N;
          dec_param_req.limb = agt_limb_t'(1);
          dec_err = write_q;
        end
        SLOT_ACTIVE_LIMBS: begin
          dec_param_req.kind = PKIND_LIMBS;
          dec_param_req.limb = agt_limb_t'(1);
          dec_err = write_q;
        end
        default: begin
          dec_err = 1'b1;
        end
      endcase
      if (dec_err) begin
        dec_next = NEXT_DONE;
      end
    end else begin
      dec_err = 1'b1;
    end

    if (dec_err || write_q) begin
      dec_rdata = '0;
    end
  end

  // Context registers

  assign ctx_access_valid = (state_q == APB_DECODE) && in_ctx && !(write_q && !strb_full_q);

  agt_csr_ctx u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_valid_i   (ctx_access_valid),
      .access_write_i   (write_q),
      .access_ctx_i     (ctx_sel),
      .access_offset_i  (local_offset),
      .access_wdata_i   (wdata_q),
      .access_err_o     (ctx_access_err),
      .access_ram_o     (ctx_access_ram),
      .access_rdata_o   (ctx_access_rdata),
      .ram_read_ready_o (ctx_ram_read_ready),
      .ram_read_i       (state_q == APB_RAM_READ),
      .ram_rdata_o      (ctx_ram_rdata),
      .ctx_state_i      (ctx_state_i),
      .ctx_tail_i       (ctx_tail_i),
      .ctx_event_valid_i(ctx_event_valid_i),
      .ctx_event_i      (ctx_event_i),
      .ctx_cfg_o        (ctx_cfg_o),
      .doorbell_valid_o (doorbell_valid_o),
      .doorbell_o       (doorbell_o),
      .kill_valid_o     (kill_valid_o),
      .kill_ctx_o       (kill_ctx_o),
      .clear_valid_o    (clear_valid_o),
      .clear_ctx_o      (clear_ctx_o),
      .ctx_irq_o        (ctx_irq_o)
  );

  // Parameter response
  logic [63:0] param_merged;

  always_comb begin
    param_merged = param_rsp_i.data;
    if (param_op_q == PARAM_MERGE_LO) begin
      param_merged[31:0] = wdata_q;
    end else begin
      param_merged[63:32] = wdata_q;
    end
  end

  // APB access sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
      addr_q <= '0;
      wdata_q <= '0;
      write_q <= 1'b0;
      strb_full_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      param_req_q <= '0;
      param_op_q <= PARAM_SINGLE;
      param_high_q <= 1'b0;
    end else begin
      unique case (state_q)
        APB_IDLE: begin
          if (apb_req_i.psel && apb_req_i.penable) begin
            addr_q <= apb_req_i.paddr;
            wdata_q <= apb_req_i.pwdata;
            write_q <= apb_req_i.pwrite;
            strb_full_q <= (apb_req_i.pstrb == '1);
            state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          param_req_q  <= dec_param_req;
          param_op_q   <= dec_param_op;
          param_high_q <= dec_param_high;
          unique case (dec_next)
            NEXT_RAM:   state_q <= APB_RAM_READ;
            NEXT_PARAM: state_q <= APB_PARAM_REQ;
            default: begin
              pready_q  <= 1'b1;
              pslverr_q <= dec_err;
              prdata_q  <= dec_rdata;
              state_q   <= APB_DONE;
            end
          endcase
        end
        APB_RAM_READ: begin
          if (ctx_ram_read_ready) begin
            state_q <= APB_RAM_DATA;
          end
        end
        APB_RAM_DATA: begin
          pready_q  <= 1'b1;
          pslverr_q <= 1'b0;
          prdata_q  <= ctx_ram_rdata;
          state_q   <= APB_DONE;
        end
        APB_PARAM_REQ: begin
          if (param_req_ready_i) begin
            state_q <= APB_PARAM_WAIT;
          end
        end
        APB_PARAM_WAIT: begin
          if (param_rsp_valid_i) begin
            if ((param_op_q == PARAM_MERGE_LO || param_op_q == PARAM_MERGE_HI)
                && !param_rsp_i.err) begin
              param_req_q.write <= 1'b1;
              param_req_q.data <= param_merged;
              param_op_q <= PARAM_SINGLE;
              state_q <= APB_PARAM_REQ;
            end else begin
              pready_q <= 1'b1;
              if (param_op_q == PARAM_STAGE) begin
                pslverr_q <= param_rsp_i.err || param_rsp_i.data[0];
              end else begin
                pslverr_q <= param_rsp_i.err;
              end
              if (write_q || param_rsp_i.err) begin
                prdata_q <= '0;
              end else begin
                prdata_q <= param_high_q ? param_rsp_i.data[63:32] : param_rsp_i.data[31:0];
              end
              state_q <= APB_DONE;
            end
          end
        end
        APB_DONE: begin
          pready_q  <= 1'b0;
          pslverr_q <= 1'b0;
          prdata_q  <= '0;
          state_q   <= APB_IDLE;
        end
        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // PPROT carries no meaning here, every access is treated alike
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign apb_rsp_o.pready = pready_q;
  assign apb_rsp_o.pslverr = pslverr_q;
  assign apb_rsp_o.prdata = prdata_q;

  assign param_req_valid_o = (state_q == APB_PARAM_REQ);
  assign param_req_o = param_req_q;

  // Window index and staging
  logic stage_write;

  assign stage_write = (state_q == APB_PARAM_WAIT) && param_rsp_valid_i
      && (param_op_q == PARAM_STAGE) && !param_rsp_i.err && !param_rsp_i.data[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_limb_q  <= '0;
      win_field_q <= '0;
      win_low_q   <= '0;
    end else begin
      if (state_q == APB_DECODE && dec_win_index_write) begin
        win_limb_q[slot_sel]  <= write_win_limb;
        win_field_q[slot_sel] <= write_win_field;
      end
      if (stage_write) begin
        win_low_q[slot_sel] <= wdata_q;
      end
    end
  end

  // Global registers
  logic global_write;
  count_t ecc_corrected_next;
  count_t ecc_uncorrected_next;
  logic [SLOTS-1:0] commit_done_set;
  irq_t global_irq_set;

  assign global_write = (state_q == APB_DECODE) && dec_global_write;
  assign ecc_corrected_next = saturated_add(ecc_corrected_q, ecc_corrected_i);
  assign ecc_uncorrected_next = saturated_add(ecc_uncorrected_q, ecc_uncorrected_i);
  assign commit_done_set = commit_done_valid_i ? (SLOTS'(1) << commit_done_slot_i) : '0;
  assign global_irq_set[GIRQ_COMMIT] = commit_done_valid_i;
  assign global_irq_set[GIRQ_ECC_CORRECTED] = |ecc_corrected_i;
  assign global_irq_set[GIRQ_ECC_UNCORRECTABLE] = |ecc_uncorrected_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_mode_q <= PF_ADAPTIVE;
      global_irq_status_q <= '0;
      global_irq_enable_q <= '0;
      commit_done_q <= '0;
      ecc_corrected_q <= '0;
      ecc_uncorrected_q <= '0;
    end else begin
      if (global_write && global_offset == GLOBAL_PF_MODE) begin
        pf_mode_q <= agt_pf_mode_e'(write_pf_mode);
      end
      if (global_write && global_offset == GLOBAL_IRQ_ENABLE) begin
        global_irq_enable_q <= wdata_q[IRQ_W-1:0];
      end

      // A status bit set in the cycle of its W1C stays set
      if (global_write && global_offset == GLOBAL_IRQ_STATUS) begin
        global_irq_status_q <= (global_irq_status_q & ~wdata_q[IRQ_W-1:0]) | global_irq_set;
      end else begin
        global_irq_status_q <= global_irq_status_q | global_irq_set;
      end
      if (global_write && global_offset == GLOBAL_COMMIT_DONE) begin
        commit_done_q <= (commit_done_q & ~wdata_q[SLOTS-1:0]) | commit_done_set;
      end else begin
        commit_done_q <= commit_done_q | commit_done_set;
      end

      // A clearing write counts the event of its own cycle
      if (global_write && global_offset == GLOBAL_ECC_CORRECTED) begin
        ecc_corrected_q <= count_t'(ecc_corrected_i);
      end else if (|ecc_corrected_i) begin
        ecc_corrected_q <= ecc_corrected_next;
      end
      if (global_write && global_offset == GLOBAL_ECC_UNCORRECTABLE) begin
        ecc_uncorrected_q <= count_t'(ecc_uncorrected_i);
      end else if (|ecc_uncorrected_i) begin
        ecc_uncorrected_q <= ecc_uncorrected_next;
      end
    end
  end

  assign pf_mode_o = pf_mode_q;
  assign global_irq_o = |(global_irq_status_q & global_irq_enable_q);

`ifndef SYNTHESIS
  // APB completer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready
                   |=> apb_req_i.psel && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("agt_csr APB access changed before PREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("agt_csr PREADY outside an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |=> !apb_rsp_o.pready)
  else $error("agt_csr PREADY longer than one cycle");

  // Parameter request handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   param_req_valid_o && !param_req_ready_i
                   |=> param_req_valid_o && $stable(
      param_req_o
  ))
  else $error("agt_csr parameter request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   param_rsp_valid_i |-> state_q == APB_PARAM_WAIT)
  else $error("agt_csr parameter response without request");

  // Commit pulses
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_done_valid_i |-> 32'(commit_done_slot_i) < SLOTS)
  else $error("agt_csr commit of a slot out of range");

`endif

endmodule
