// APB4 phase rules and slave response
module fel_apb_checker (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pready,
    input logic [31:0] i_prdata,
    input logic i_pslverr
);

  property setup_then_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty

  property response_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> !$isunknown(
        {i_pready, i_pslverr}
    );
  endproperty

  assert property (setup_then_access)
  else begin
    $error("APB: setup phase not followed by access");
    fel_tb_pkg::tb_log::error($sformatf("APB: setup phase not followed by access"));
  end

  assert property (response_known)
  else begin
    $error("APB: PREADY or PSLVERR unknown in the access phase");
    fel_tb_pkg::tb_log::error($sformatf("APB: PREADY or PSLVERR unknown in the access phase"));
  end

endmodule
