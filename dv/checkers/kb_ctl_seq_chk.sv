module kb_ctl_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_enable,
    input logic seq_cfg_loaded,
    input logic seq_run,
    input logic seq_tr_en,
    input logic seq_fs_en,
    input logic seq_fr_en,
    input logic seq_cpr_en,
    input logic seq_dm_en,
    input logic [1:0] seq_ea_mode,
    input logic seq_ea_seed
);

  // enables of earlier steps stay on in later steps
  a_dm_needs_cpr :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dm_en |-> seq_cpr_en);

  a_cpr_needs_fr :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cpr_en |-> seq_fr_en);

  a_fr_needs_fs :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fr_en |-> seq_fs_en);

  a_fs_needs_tr :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fs_en |-> (seq_tr_en && seq_ea_mode != 2'd0));

  a_tr_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tr_en |-> seq_run);

  // nothing runs without the enable and a configuration
  a_run_needs_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run |-> ($past(seq_enable) && $past(seq_cfg_loaded)));

  a_seed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ea_seed |=> !seq_ea_seed);

endmodule

bind kb_ctl_seq kb_ctl_seq_chk u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_enable(seq_enable),
    .seq_cfg_loaded(seq_cfg_loaded),
    .seq_run(seq_run),
    .seq_tr_en(seq_tr_en),
    .seq_fs_en(seq_fs_en),
    .seq_fr_en(seq_fr_en),
    .seq_cpr_en(seq_cpr_en),
    .seq_dm_en(seq_dm_en),
    .seq_ea_mode(seq_ea_mode),
    .seq_ea_seed(seq_ea_seed)
);
