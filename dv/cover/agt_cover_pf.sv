// Cover points of the prefetch table, bound into agt_strm_pf
module agt_cover_pf #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DIST_W  = 5
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   wr_en_i,
    input logic                                   hit_i,
    input logic [        ENTRIES-1:0]             near_i,
    input logic [        ENTRIES-1:0][DIST_W-1:0] dist_i,
    input logic [         DIST_W-1:0]             advance_i,
    input logic [$clog2(ENTRIES)-1:0]             target_i
);

  logic [ENTRIES-1:0] collide_on_hit;
  logic [ENTRIES-1:0] collide_on_insert;

  // Another entry expects the address that the updated or new entry now expects
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    assign collide_on_hit[e] = hit_i && near_i[e] && (dist_i[e] == advance_i) && (target_i != e);
    assign collide_on_insert[e] = !hit_i && near_i[e] && (dist_i[e] == DIST_W'(2));
  end

  // Cover points
  cov_collide_on_hit :
  cover property (@(posedge clk_i) rst_ni && wr_en_i && (|collide_on_hit));
  cov_collide_on_insert :
  cover property (@(posedge clk_i) rst_ni && wr_en_i && (|collide_on_insert));

endmodule

bind agt_strm_pf agt_cover_pf #(
    .ENTRIES(ENTRIES),
    .DIST_W (DIST_W)
) u_cover_pf (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (wr_en),
    .hit_i    (s2_hit_q),
    .near_i   (s2_near_q),
    .dist_i   (s2_dist_q),
    .advance_i(advance),
    .target_i (target)
);
