// Cover points of dispatched jobs, bound into agt_cmd_disp
module agt_cover_disp
  import agt_pkg::*;
  import agt_cmd_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               issue_i,
    input logic               runs_i,
    input agt_cmd_job_t       job_i,
    input logic         [7:0] cause_i
);

  localparam int unsigned CONTEXTS = AGT_CFG.contexts;
  localparam int unsigned LOG_N_MIN = AGT_CFG.log_n_min;
  localparam int unsigned LOG_N_MAX = AGT_CFG.log_n_max;

  logic start;
  logic [CONTEXTS-1:0] seen_q;
  agt_logn_t [CONTEXTS-1:0] last_log_n_q;
  agt_logn_t last_log_n;
  logic [32:0] conjugate;

  assign start = issue_i && runs_i;
  assign last_log_n = last_log_n_q[job_i.ctx];
  assign conjugate = (33'd2 << job_i.log_n) - 33'd1;

  // Ring degree of each context's last running job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (start) begin
      seen_q[job_i.ctx] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      last_log_n_q[job_i.ctx] <= job_i.log_n;
    end
  end

  // Cover points
  cov_n16_to_n12 :
  cover property (@(posedge clk_i) rst_ni && start && seen_q[job_i.ctx] &&
      (last_log_n == agt_logn_t'(16)) && (job_i.log_n == agt_logn_t'(12)));
  cov_largest_to_smallest_n :
  cover property (@(posedge clk_i) rst_ni && start && seen_q[job_i.ctx] &&
      (last_log_n == agt_logn_t'(LOG_N_MAX)) && (job_i.log_n == agt_logn_t'(LOG_N_MIN)));
  cov_conjugation :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_AUTOMORPH) &&
      (33'(job_i.galois) == conjugate));

  // Every ring degree of the build, each its own point
  cov_ntt_n12 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_NTT) &&
      (job_i.log_n == agt_logn_t'(12)));
  cov_intt_n12 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_INTT) &&
      (job_i.log_n == agt_logn_t'(12)));
  cov_ntt_n13 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_NTT) &&
      (job_i.log_n == agt_logn_t'(13)));
  cov_intt_n13 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_INTT) &&
      (job_i.log_n == agt_logn_t'(13)));
  cov_ntt_n14 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_NTT) &&
      (job_i.log_n == agt_logn_t'(14)));
  cov_intt_n14 :
  cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_INTT) &&
      (job_i.log_n == agt_logn_t'(14)));
  if (LOG_N_MAX >= 15) begin : g_n15
    cov_ntt_n15 :
    cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_NTT) &&
        (job_i.log_n == agt_logn_t'(15)));
    cov_intt_n15 :
    cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_INTT) &&
        (job_i.log_n == agt_logn_t'(15)));
  end
  if (LOG_N_MAX >= 16) begin : g_n16
    cov_ntt_n16 :
    cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_NTT) &&
        (job_i.log_n == agt_logn_t'(16)));
    cov_intt_n16 :
    cover property (@(posedge clk_i) rst_ni && start && (job_i.opcode == OP_INTT) &&
        (job_i.log_n == agt_logn_t'(16)));
  end

  cov_cause_opcode :
  cover property (@(posedge clk_i) rst_ni && issue_i && (cause_i == CAUSE_OPCODE));
  cov_cause_field :
  cover property (@(posedge clk_i) rst_ni && issue_i && (cause_i == CAUSE_FIELD));
  cov_cause_align :
  cover property (@(posedge clk_i) rst_ni && issue_i && (cause_i == CAUSE_ALIGN));
  cov_cause_slot :
  cover property (@(posedge clk_i) rst_ni && issue_i && (cause_i == CAUSE_SLOT));
  cov_cause_capacity :
  cover property (@(posedge clk_i) rst_ni && issue_i && (cause_i == CAUSE_CAPACITY));

endmodule

bind agt_cmd_disp agt_cover_disp u_cover_disp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .issue_i(issue),
    .runs_i (runs),
    .job_i  (job_o),
    .cause_i(cause_q)
);
