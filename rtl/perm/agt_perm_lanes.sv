// Lane map between gathered order and ring order
//
// Each map is a fixed wiring chosen by the pass: the gathered lane of a C-order
// lane (gamma) and a rotation of the lane index by the pass length. The read
// side gives ring lane l the gathered lane gamma(rotl(l)); the write side puts
// ring lane rotr(c) on gathered lane gamma(c).
module agt_perm_lanes
  import agt_pkg::*;
  import agt_ntt_pkg::*;
#(
    parameter bit WRITE = 1'b0
) (
    input  logic [MAP_W-1:0] map_i,
    input  blk_t             blk_i,
    output blk_t             blk_o
);

  typedef logic [MAPS-1:0][ROW_COEFS-1:0][LOG_ROW_COEFS-1:0] source_t;

  // Source lane of every output lane, for every map
  function automatic source_t sources();
    source_t table_out;
    for (int unsigned m = 0; m < MAPS; m++) begin
      for (int unsigned c = 0; c < ROW_COEFS; c++) begin
        if (WRITE) begin
          table_out[m][gamma_lane(map_gamma(m), c)] =
              LOG_ROW_COEFS'(rotate_right(c, map_rotation(m)));
        end else begin
          table_out[m][c] =
              LOG_ROW_COEFS'(gamma_lane(map_gamma(m), rotate_left(c, map_rotation(m))));
        end
      end
    end
    return table_out;
  endfunction

  localparam source_t SOURCE = sources();

  always_comb begin
    for (int unsigned c = 0; c < ROW_COEFS; c++) begin
      blk_o[c] = blk_i[SOURCE[0][c]];
      for (int unsigned m = 1; m < MAPS; m++) begin
        if (map_i == MAP_W'(m)) begin
          blk_o[c] = blk_i[SOURCE[m][c]];
        end
      end
    end
  end

endmodule
