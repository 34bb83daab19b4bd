// Cover points across units, bound into agt_top
module agt_cover_top (
    input logic clk_i,
    input logic rst_ni,
    input logic kill_valid_i,
    input logic commit_i,
    input logic commit_done_i
);

  // Cover points
  cov_kill_on_commit :
  cover property (@(posedge clk_i) rst_ni && kill_valid_i && commit_i);
  cov_kill_on_commit_done :
  cover property (@(posedge clk_i) rst_ni && kill_valid_i && commit_done_i);

endmodule

bind agt_top agt_cover_top u_cover_top (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .kill_valid_i (kill_valid),
    .commit_i     (u_param.commit_any),
    .commit_done_i(commit_done_valid)
);
