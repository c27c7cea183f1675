// Valid/ready rules of one channel
module fel_handshake_checker #(
    parameter string NAME = "channel",
    parameter int unsigned WIDTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_ready,
    input logic [WIDTH-1:0] i_payload
);

  // Held valid keeps its payload until taken
  property held_until_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid && $stable(
        i_payload
    );
  endproperty

  property payload_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
        i_payload
    );
  endproperty

  assert property (held_until_ready)
  else begin
    $error("%s: valid dropped or payload changed before ready", NAME);
    fel_tb_pkg::tb_log::error($sformatf("%s: valid dropped or payload changed before ready", NAME));
  end

  assert property (payload_known)
  else begin
    $error("%s: unknown payload while valid", NAME);
    fel_tb_pkg::tb_log::error($sformatf("%s: unknown payload while valid", NAME));
  end

endmodule
