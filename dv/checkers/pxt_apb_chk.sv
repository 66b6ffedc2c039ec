// APB completer protocol checker

module pxt_apb_chk #(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [AddrW-1:0] paddr,
    input logic [DataW-1:0] pwdata,
    input logic [      3:0] pstrb,
    input logic [DataW-1:0] prdata,
    input logic             pready,
    input logic             pslverr
);

  logic setup;
  logic access;
  assign setup  = psel && !penable;
  assign access = psel && penable;

  // Requester side: setup, then access with the same transfer
  a_enable_sel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("pxt_apb_chk %m: penable without psel");

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("pxt_apb_chk %m: setup phase not followed by its access phase");

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("pxt_apb_chk %m: transfer changed during a wait state");

  a_access_end :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable)
  else $error("pxt_apb_chk %m: penable held after the transfer ended");

  // Completer side: responses only in the access phase
  a_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("pxt_apb_chk %m: pready outside the access phase");

  a_error_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready)
  else $error("pxt_apb_chk %m: pslverr outside a completing access phase");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, pready, pslverr}))
  else $error("pxt_apb_chk %m: X on psel, pready or pslverr");

  a_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {penable, pwrite, paddr}
  ))
  else $error("pxt_apb_chk %m: X on APB control in a transfer");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("pxt_apb_chk %m: X on prdata");

  // No response while in reset
  // Skip the first clock edge after a random start
  logic edge_seen;

  pxt_first_edge u_first_edge (
      .clk      (clk),
      .edge_seen(edge_seen)
  );

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && edge_seen |-> !pready && !pslverr)
  else $error("pxt_apb_chk %m: response during reset");

endmodule
