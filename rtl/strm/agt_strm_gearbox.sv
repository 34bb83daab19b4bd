// Width converter between rows and chunks
//
// Input words of IN_UNITS units are appended above the buffered units, and the
// lowest OUT_UNITS units leave as one output word. Spare units above
// IN_UNITS + OUT_UNITS let input and output both move every cycle without a
// path from out_ready_i to in_ready_o. One is enough where the output is the
// wider side, and an output narrower than the input needs OUT_UNITS spares.
module agt_strm_gearbox #(
    parameter int unsigned UNIT_W = 1024,
    parameter int unsigned IN_UNITS = 2,
    parameter int unsigned OUT_UNITS = 9,
    parameter int unsigned SPARE_UNITS = 1,
    localparam int unsigned BUF_UNITS = IN_UNITS + OUT_UNITS + SPARE_UNITS,
    localparam int unsigned FILL_W = $clog2(BUF_UNITS + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic [ IN_UNITS*UNIT_W-1:0] in_i,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic [OUT_UNITS*UNIT_W-1:0] out_o,
    output logic                        empty_o
);

  typedef logic [UNIT_W-1:0] unit_t;

  unit_t [BUF_UNITS-1:0] buf_q;
  unit_t [BUF_UNITS-1:0] buf_d;
  unit_t [IN_UNITS-1:0] in_units;
  logic [FILL_W-1:0] fill_q;
  logic [FILL_W-1:0] base;
  logic push;
  logic pop;

  assign in_units = in_i;
  assign out_valid_o = (fill_q >= FILL_W'(OUT_UNITS));
  assign in_ready_o = (fill_q <= FILL_W'(BUF_UNITS - IN_UNITS));
  assign out_o = buf_q[OUT_UNITS-1:0];
  assign empty_o = (fill_q == '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign base = pop ? fill_q - FILL_W'(OUT_UNITS) : fill_q;

  // Shift out, then append above the remaining units
  always_comb begin
    for (int unsigned u = 0; u < BUF_UNITS; u++) begin
      if (!pop) begin
        buf_d[u] = buf_q[u];
      end else if (u + OUT_UNITS < BUF_UNITS) begin
        buf_d[u] = buf_q[u+OUT_UNITS];
      end else begin
        buf_d[u] = '0;
      end
      for (int unsigned k = 0; k < IN_UNITS; k++) begin
        if (push && (32'(base) + k == u)) begin
          buf_d[u] = in_units[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (flush_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= base + (push ? FILL_W'(IN_UNITS) : '0);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FILL_W'(BUF_UNITS))
  else $error("agt_strm_gearbox fill past buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("agt_strm_gearbox output changed while stalled");
`endif

endmodule
