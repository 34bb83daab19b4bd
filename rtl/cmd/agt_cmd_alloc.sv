// Scratchpad partition allocator
//
// The live partitions, at most one per job slot, are kept sorted by base in a
// short list of page ranges. A request goes into the first gap that fits once
// its base is aligned, which takes one comparison per gap and no search. A
// free takes the job's range out and closes the list up. An allocation is
// refused in a cycle with a free, so the list changes once per cycle.
module agt_cmd_alloc
  import agt_pkg::*;
  import agt_cmd_pkg::*;
#(
    parameter int unsigned SPAD_PAGES = PAGES,
    localparam int unsigned JOBS = AGT_CFG.job_slots
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic      [PAGE_W-1:0] pages_i,
    input  logic      [       1:0] align_i,
    output logic                   fit_o,
    output agt_row_t               base_o,
    input  logic                   alloc_valid_i,
    input  agt_job_t               alloc_job_i,
    input  logic                   free_valid_i,
    input  agt_job_t               free_job_i,
    output agt_part_t [  JOBS-1:0] part_o
);

  localparam int unsigned SUM_W = PAGE_W + 1;
  localparam int unsigned POS_W = $clog2(JOBS + 1);

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [SUM_W-1:0] page_sum_t;

  typedef struct packed {
    logic valid;
    agt_job_t job;
    page_t base;
    page_t limit;
  } range_t;

  range_t [JOBS-1:0] list_q;
  range_t [JOBS-1:0] list_d;
  agt_part_t [JOBS-1:0] part_q;

  function automatic agt_row_t page_row(input page_t page);
    return agt_row_t'(page) << PAGE_SHIFT;
  endfunction

  // Gaps before each range and after the last
  page_sum_t [JOBS:0] gap_start;
  logic [JOBS:0] gap_fit;
  logic [POS_W-1:0] fit_pos;
  logic fit_any;
  page_t fit_base;
  page_t fit_limit;
  page_sum_t align_mask;

  assign align_mask = (SUM_W'(1) << align_i) - 1'b1;

  always_comb begin
    for (int unsigned g = 0; g <= JOBS; g++) begin
      page_sum_t low;
      page_sum_t high;
      logic open;
      if (g == 0) begin
        low  = '0;
        open = 1'b1;
      end else begin
        low  = SUM_W'(list_q[g-1].limit);
        open = list_q[g-1].valid;
      end
      if ((g < JOBS) && list_q[g%JOBS].valid) begin
        high = SUM_W'(list_q[g%JOBS].base);
      end else begin
        high = SUM_W'(SPAD_PAGES);
      end
      gap_start[g] = (low + align_mask) & ~align_mask;
      gap_fit[g]   = open && (gap_start[g] + SUM_W'(pages_i) <= high);
    end
  end

  // First fit
  always_comb begin
    fit_any  = 1'b0;
    fit_pos  = '0;
    fit_base = '0;
    for (int unsigned g = 0; g <= JOBS; g++) begin
      if (gap_fit[g] && !fit_any) begin
        fit_any  = 1'b1;
        fit_pos  = POS_W'(g);
        fit_base = page_t'(gap_start[g]);
      end
    end
    fit_limit = fit_base + page_t'(pages_i);
  end

  assign fit_o  = fit_any && !free_valid_i;
  assign base_o = page_row(fit_base);

  // Insert or remove, keeping the order
  // Jobs that failed their checks end without a partition, so a free may find nothing
  logic [POS_W-1:0] free_pos;
  logic free_hit;

  always_comb begin
    free_pos = '0;
    free_hit = 1'b0;
    for (int unsigned k = 0; k < JOBS; k++) begin
      if (list_q[k].valid && (list_q[k].job == free_job_i)) begin
        free_pos = POS_W'(k);
        free_hit = 1'b1;
      end
    end
  end

  always_comb begin
    list_d = list_q;
    if (free_valid_i) begin
      for (int unsigned k = 0; k < JOBS; k++) begin
        if (free_hit && (POS_W'(k) >= free_pos)) begin
          list_d[k] = (k + 1 < JOBS) ? list_q[(k+1)%JOBS] : '0;
        end
      end
    end else if (alloc_valid_i) begin
      for (int unsigned k = 0; k < JOBS; k++) begin
        if (POS_W'(k) == fit_pos) begin
          list_d[k] = '{valid: 1'b1, job: alloc_job_i, base: fit_base, limit: fit_limit};
        end else if (POS_W'(k) > fit_pos) begin
          list_d[k] = list_q[(k+JOBS-1)%JOBS];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      part_q <= '0;
    end else begin
      list_q <= list_d;
      if (free_valid_i) begin
        part_q[free_job_i] <= '0;
      end else if (alloc_valid_i) begin
        part_q[alloc_job_i] <= '{base: page_row(fit_base), limit: page_row(fit_limit)};
      end
    end
  end

  assign part_o = part_q;

`ifndef SYNTHESIS
  logic parts_disjoint;
  logic list_sorted;
  logic [JOBS-1:0] job_live;

  always_comb begin
    parts_disjoint = 1'b1;
    for (int unsigned j = 0; j < JOBS; j++) begin
      for (int unsigned k = j + 1; k < JOBS; k++) begin
        if ((part_q[j].base < part_q[j].limit) && (part_q[k].base < part_q[k].limit) &&
            (part_q[j].base < part_q[k].limit) && (part_q[k].base < part_q[j].limit)) begin
          parts_disjoint = 1'b0;
        end
      end
    end
  end

  always_comb begin
    list_sorted = 1'b1;
    job_live = '0;
    for (int unsigned k = 0; k < JOBS; k++) begin
      if (list_q[k].valid) begin
        job_live[list_q[k].job] = 1'b1;
        if ((list_q[k].base >= list_q[k].limit) || (32'(list_q[k].limit) > SPAD_PAGES)) begin
          list_sorted = 1'b0;
        end
        if ((k > 0) && (!list_q[(k+JOBS-1)%JOBS].valid ||
                        (list_q[(k+JOBS-1)%JOBS].limit > list_q[k].base))) begin
          list_sorted = 1'b0;
        end
      end
    end
  end

  // Live partitions never overlap, also in the form the formal flow reads
  assert property (@(posedge clk_i) !rst_ni || parts_disjoint);
  assert property (@(posedge clk_i) disable iff (!rst_ni) parts_disjoint)
  else $error("agt_cmd_alloc partitions overlap");
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_sorted)
  else $error("agt_cmd_alloc range list out of order");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i |-> fit_o && !job_live[alloc_job_i])
  else $error("agt_cmd_alloc allocation without a fit or for a live job");
`endif

endmodule
