`timescale 1ns / 1ps
// Reset of the agt_top netlist from an unknown state, with the control outputs checked after it
module agt_netlist_reset_tb;
`include "agt_netlist_ports.vh"

  localparam integer UNKNOWN_CYCLES = 4;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 32;

  reg clk;
  reg rst_n;
  wire [APB_RSP_W-1:0] apb_rsp;
  wire [PORTS*AXI_REQ_W-1:0] axi_req;
  wire [CONTEXTS-1:0] ctx_irq;
  wire global_irq;
  integer cycle;
  integer port;
  integer unknown;

  // Every register and RAM starts unknown, and so does the reset input. The
  // inputs other than the reset are idle.
  agt_top u_top (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .apb_req_i   ({APB_REQ_W{1'b0}}),
      .apb_rsp_o   (apb_rsp),
      .axi_req_o   (axi_req),
      .axi_rsp_i   ({(PORTS * AXI_RSP_W) {1'b0}}),
      .ctx_irq_o   (ctx_irq),
      .global_irq_o(global_irq)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // A bit that is X or Z makes its reduction X
  task check_bit(input value, input [8*24-1:0] name, input integer index);
    if ((^value) === 1'bx) begin
      $display("unknown %0s[%0d] %b in cycle %0d after reset", name, index, value, cycle);
      unknown = unknown + 1;
    end
  endtask

  task check_outputs;
    begin
      check_bit(apb_rsp[APB_PREADY], "apb pready", 0);
      check_bit(apb_rsp[APB_PSLVERR], "apb pslverr", 0);
      for (port = 0; port < PORTS; port = port + 1) begin
        check_bit(axi_req[port*AXI_REQ_W+AXI_AW_VALID], "axi aw_valid", port);
        check_bit(axi_req[port*AXI_REQ_W+AXI_W_VALID], "axi w_valid", port);
        check_bit(axi_req[port*AXI_REQ_W+AXI_B_READY], "axi b_ready", port);
        check_bit(axi_req[port*AXI_REQ_W+AXI_AR_VALID], "axi ar_valid", port);
        check_bit(axi_req[port*AXI_REQ_W+AXI_R_READY], "axi r_ready", port);
      end
      for (port = 0; port < CONTEXTS; port = port + 1) begin
        check_bit(ctx_irq[port], "ctx_irq", port);
      end
      check_bit(global_irq, "global_irq", 0);
    end
  endtask

  initial begin
    unknown = 0;
    cycle = 0;
    rst_n = 1'bx;
    repeat (UNKNOWN_CYCLES) @(posedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // At the release, then once a cycle between the edges
    #0.1 check_outputs;
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
    end
    if (unknown == 0) begin
      $display("netlist reset check: pass, %0d cycles", CHECK_CYCLES);
    end else begin
      $display("netlist reset check: fail, %0d unknown samples", unknown);
    end
    $finish;
  end

endmodule
