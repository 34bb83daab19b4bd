// Widths of agt_top's ports and bit positions of its control signals, printed as localparams
module agt_netlist_ports;
  import agt_pkg::*;

  function automatic int unsigned one_bit(input logic [1023:0] value);
    for (int unsigned i = 0; i < 1024; i++) begin
      if (value[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  agt_apb_rsp_t apb_rsp;
  agt_axi_req_t axi_req;

  initial begin
    $display("localparam integer PORTS = %0d;", AGT_CFG.axi_ports);
    $display("localparam integer CONTEXTS = %0d;", AGT_CFG.contexts);
    $display("localparam integer APB_REQ_W = %0d;", $bits(agt_apb_req_t));
    $display("localparam integer APB_RSP_W = %0d;", $bits(agt_apb_rsp_t));
    $display("localparam integer AXI_REQ_W = %0d;", $bits(agt_axi_req_t));
    $display("localparam integer AXI_RSP_W = %0d;", $bits(agt_axi_rsp_t));

    apb_rsp = '0;
    apb_rsp.pready = 1'b1;
    $display("localparam integer APB_PREADY = %0d;", one_bit(1024'(apb_rsp)));
    apb_rsp = '0;
    apb_rsp.pslverr = 1'b1;
    $display("localparam integer APB_PSLVERR = %0d;", one_bit(1024'(apb_rsp)));

    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    $display("localparam integer AXI_AW_VALID = %0d;", one_bit(1024'(axi_req)));
    axi_req = '0;
    axi_req.w_valid = 1'b1;
    $display("localparam integer AXI_W_VALID = %0d;", one_bit(1024'(axi_req)));
    axi_req = '0;
    axi_req.b_ready = 1'b1;
    $display("localparam integer AXI_B_READY = %0d;", one_bit(1024'(axi_req)));
    axi_req = '0;
    axi_req.ar_valid = 1'b1;
    $display("localparam integer AXI_AR_VALID = %0d;", one_bit(1024'(axi_req)));
    axi_req = '0;
    axi_req.r_ready = 1'b1;
    $display("localparam integer AXI_R_READY = %0d;", one_bit(1024'(axi_req)));
    $finish;
  end

endmodule
