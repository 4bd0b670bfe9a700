module kb_ctl_cfg_chk #(
    parameter int CFG_W = 704
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_promote,
    input logic cfg_pend_q,
    input logic cfg_link,
    input logic fs_lock,
    input logic fs_train_word,
    input logic [CFG_W-1:0] cfg_active,
    input logic cfg_epoch
);

  // the active set and the epoch move together and only on a promotion
  a_active_on_promote :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_promote |=> ($stable(cfg_active) && $stable(cfg_epoch)));

  a_epoch_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_promote |=> (cfg_epoch != $past(cfg_epoch)));

  a_promote_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_promote |-> (cfg_pend_q && cfg_link && (fs_train_word || !fs_lock)));

endmodule

bind kb_ctl_cfg kb_ctl_cfg_chk #(
    .CFG_W(CFG_W)
) u_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_promote(cfg_promote),
    .cfg_pend_q(cfg_pend_q),
    .cfg_link(cfg_link),
    .fs_lock(fs_lock),
    .fs_train_word(fs_train_word),
    .cfg_active(cfg_active),
    .cfg_epoch(cfg_epoch)
);
