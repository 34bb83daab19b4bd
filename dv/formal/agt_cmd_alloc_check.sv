// Property wrapper of agt_cmd_alloc
//
// The environment allocates at least one page, only when the unit reports a
// fit and only for a job without a partition, as the dispatcher does, and
// frees any job at any time. A shadow copy keeps each live job's granted range. The properties say
// that an offered range is aligned, inside the scratchpad and clear of every
// live partition, that part_o shows exactly the granted ranges, and that any
// aligned range clear of the live partitions is offered, so freed space is
// reused. The free input probe_page_i names the range that last check tries.
module agt_cmd_alloc_check
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter int unsigned SPAD_PAGES = 12,
    localparam int unsigned JOBS = AGT_CFG.job_slots
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic     [PAGE_W-1:0] pages_i,
    input logic     [       1:0] align_i,
    input logic                  alloc_i,
    input agt_job_t              alloc_job_i,
    input logic                  free_valid_i,
    input agt_job_t              free_job_i,
    input logic     [PAGE_W-1:0] probe_page_i
);

  localparam int unsigned SUM_W = ROW_W + 1;
  localparam int unsigned SPAD_ROWS = SPAD_PAGES * PAGE_ROWS;

  typedef logic [SUM_W-1:0] row_sum_t;

  logic fit;
  agt_row_t base;
  logic alloc_valid;
  agt_part_t [JOBS-1:0] part;

  agt_cmd_alloc #(
      .SPAD_PAGES(SPAD_PAGES)
  ) u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pages_i      (pages_i),
      .align_i      (align_i),
      .fit_o        (fit),
      .base_o       (base),
      .alloc_valid_i(alloc_valid),
      .alloc_job_i  (alloc_job_i),
      .free_valid_i (free_valid_i),
      .free_job_i   (free_job_i),
      .part_o       (part)
  );

  // Dispatcher side
  logic [JOBS-1:0] live_q;
  agt_part_t [JOBS-1:0] granted_q;
  row_sum_t request_rows;
  row_sum_t offer_limit;

  assign alloc_valid  = alloc_i && fit && !live_q[alloc_job_i] && (pages_i != '0);
  assign request_rows = row_sum_t'(pages_i) << PAGE_SHIFT;
  assign offer_limit  = row_sum_t'(base) + request_rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      granted_q <= '0;
    end else if (free_valid_i) begin
      live_q[free_job_i] <= 1'b0;
      granted_q[free_job_i] <= '0;
    end else if (alloc_valid) begin
      live_q[alloc_job_i] <= 1'b1;
      granted_q[alloc_job_i] <= '{base: base, limit: agt_row_t'(offer_limit)};
    end
  end

  // Range checks
  function automatic logic overlaps(input row_sum_t base_a, input row_sum_t limit_a,
                                    input row_sum_t base_b, input row_sum_t limit_b);
    return (base_a < limit_a) && (base_b < limit_b) && (base_a < limit_b) && (base_b < limit_a);
  endfunction

  function automatic logic aligned(input row_sum_t row, input logic [1:0] align);
    row_sum_t mask;
    mask = (row_sum_t'(PAGE_ROWS) << align) - 1'b1;
    return (row & mask) == '0;
  endfunction

  row_sum_t probe_base;
  row_sum_t probe_limit;
  logic probe_clear;
  logic offer_clear;
  logic parts_disjoint;
  logic [JOBS-1:0] part_inside;
  logic [JOBS-1:0] part_granted;

  assign probe_base  = row_sum_t'(probe_page_i) << PAGE_SHIFT;
  assign probe_limit = probe_base + request_rows;

  always_comb begin
    probe_clear = aligned(probe_base, align_i) && (probe_limit <= row_sum_t'(SPAD_ROWS));
    offer_clear = aligned(row_sum_t'(base), align_i) && (offer_limit <= row_sum_t'(SPAD_ROWS));
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (live_q[j] && overlaps(
              probe_base, probe_limit, row_sum_t'(granted_q[j].base), row_sum_t'(granted_q[j].limit)
          )) begin
        probe_clear = 1'b0;
      end
      if (live_q[j] && overlaps(
              row_sum_t'(base), offer_limit, row_sum_t'(part[j].base), row_sum_t'(part[j].limit)
          )) begin
        offer_clear = 1'b0;
      end
    end
  end

  always_comb begin
    parts_disjoint = 1'b1;
    for (int unsigned j = 0; j < JOBS; j++) begin
      part_inside[j] = !live_q[j] || ((part[j].base <= part[j].limit)
          && (32'(part[j].limit) <= SPAD_ROWS));
      part_granted[j] = live_q[j] ? (part[j] == granted_q[j]) : (part[j] == '0);
      for (int unsigned k = j + 1; k < JOBS; k++) begin
        if (live_q[j] && live_q[k] && overlaps(
                row_sum_t'(part[j].base),
                row_sum_t'(part[j].limit),
                row_sum_t'(part[k].base),
                row_sum_t'(part[k].limit)
            )) begin
          parts_disjoint = 1'b0;
        end
      end
    end
  end

  // Range list lemmas for the induction, on the unit's own list
  logic list_compact;
  logic list_ordered;
  logic list_granted;
  logic [JOBS-1:0] list_holds_live;

  always_comb begin
    list_compact = 1'b1;
    list_ordered = 1'b1;
    list_granted = 1'b1;
    list_holds_live = '0;
    for (int unsigned k = 0; k < JOBS; k++) begin
      if (u_alloc.list_q[k].valid) begin
        if ((k > 0) && !u_alloc.list_q[(k+JOBS-1)%JOBS].valid) begin
          list_compact = 1'b0;
        end
        if ((k > 0) && (u_alloc.list_q[(k+JOBS-1)%JOBS].limit > u_alloc.list_q[k].base)) begin
          list_ordered = 1'b0;
        end
        if ((u_alloc.list_q[k].base >= u_alloc.list_q[k].limit)
            || (32'(u_alloc.list_q[k].limit) > SPAD_PAGES)) begin
          list_ordered = 1'b0;
        end
        if (!live_q[u_alloc.list_q[k].job] || list_holds_live[u_alloc.list_q[k].job]
            || (granted_q[u_alloc.list_q[k].job].base != (agt_row_t'(u_alloc.list_q[k].base) << PAGE_SHIFT))
            || (granted_q[u_alloc.list_q[k].job].limit != (agt_row_t'(u_alloc.list_q[k].limit) << PAGE_SHIFT))) begin
          list_granted = 1'b0;
        end
        list_holds_live[u_alloc.list_q[k].job] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assert property (@(posedge clk_i) !rst_ni || parts_disjoint);
  assert property (@(posedge clk_i) !rst_ni || (&part_inside));
  assert property (@(posedge clk_i) !rst_ni || (&part_granted));
  assert property (@(posedge clk_i) !rst_ni || !fit || offer_clear);
  assert property (@(posedge clk_i) !rst_ni || free_valid_i || !probe_clear || fit);
  assert property (@(posedge clk_i) !rst_ni || (list_compact && list_ordered && list_granted));
  assert property (@(posedge clk_i) !rst_ni || (list_holds_live == live_q));
  cover property (@(posedge clk_i) rst_ni && (&live_q) && alloc_i);
`else
`ifndef SYNTHESIS
  // Live partitions disjoint, inside the scratchpad and as granted
  assert property (@(posedge clk_i) disable iff (!rst_ni) parts_disjoint)
  else $error("agt_cmd_alloc_check live partitions overlap");
  assert property (@(posedge clk_i) disable iff (!rst_ni) &part_inside)
  else $error("agt_cmd_alloc_check partition outside the scratchpad");
  assert property (@(posedge clk_i) disable iff (!rst_ni) &part_granted)
  else $error("agt_cmd_alloc_check partition differs from its grant");

  // Offer aligned and clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) fit |-> offer_clear)
  else $error("agt_cmd_alloc_check offered range not clear");

  // Clear range offered, so freed space is reused
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_valid_i && probe_clear |-> fit)
  else $error("agt_cmd_alloc_check clear range refused");

  // Range list lemmas
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   list_compact && list_ordered && list_granted && list_holds_live == live_q)
  else $error("agt_cmd_alloc_check range list differs from the live partitions");

  cover property (@(posedge clk_i) disable iff (!rst_ni) &live_q && alloc_i);
`endif
`endif

endmodule
