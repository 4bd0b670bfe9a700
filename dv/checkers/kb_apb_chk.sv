module kb_apb_chk (
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);

  wire setup = psel && !penable;
  wire access = psel && penable;

  // requester rules
  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) setup |=> access);

  a_enable_needs_select :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel);

  a_access_ends :
  assert property (@(posedge pclk) disable iff (!presetn) (access && pready) |=> !penable);

  a_stable_in_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      access |-> ($stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb)));

  a_read_strobes_low :
  assert property (@(posedge pclk) disable iff (!presetn) (psel && !pwrite) |-> (pstrb == 4'b0000));

  a_held_while_waiting :
  assert property (@(posedge pclk) disable iff (!presetn) (access && !pready) |=> access);

  // completer rules, with a wait state only in the first cycle after reset
  a_not_ready_in_reset :
  assert property (@(posedge pclk) !presetn |-> !pready);

  a_ready_after_reset :
  assert property (@(posedge pclk) disable iff (!presetn) $past(presetn) |-> pready);

  a_error_in_access_only :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> access);

  a_read_data_known :
  assert property (@(posedge pclk) disable iff (!presetn) (access && !pwrite) |-> !$isunknown(prdata));

endmodule

bind kb_ctl_regs kb_apb_chk u_apb_chk (
    .pclk(pclk),
    .presetn(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr)
);
