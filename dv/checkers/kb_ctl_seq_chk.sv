module kb_ctl_seq_chk #(
    parameter int CD_MAX = 12000,
    parameter int SCAN_REACH = 4096
) (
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
    input logic seq_ea_seed,
    input logic seq_cd_neg,
    input logic signed [17:0] seq_cd_psnm,
    input logic scan_mode,
    input logic scan_showing,
    input logic scan_done,
    input logic scan_next,
    input logic ea_center_fault,
    input logic seq_center_fault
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

  // The scan covers both signs itself. Its fine candidates may pass a range end by the half window,
  // and everything else, the scan result too, stays inside the range of the build.
  a_scan_positive :
  assert property (@(posedge clk) disable iff (!rst_n) scan_mode |-> !seq_cd_neg);

  a_cd_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !scan_showing |-> ((seq_cd_psnm >= -CD_MAX) && (seq_cd_psnm <= CD_MAX)));

  a_candidate_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_cd_psnm >= -CD_MAX - SCAN_REACH) && (seq_cd_psnm <= CD_MAX + SCAN_REACH));

  a_scan_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done |=> !scan_done);

  a_scan_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_done && scan_next));

  // a centre fault while running restarts or re-seeds, and shows in STATUS
  a_center_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_run && seq_enable && seq_cfg_loaded && ea_center_fault) |=>
      ((!seq_tr_en || seq_ea_seed) && seq_center_fault));

endmodule

bind kb_ctl_seq kb_ctl_seq_chk #(
    .CD_MAX(CD_MAX_PSNM),
    .SCAN_REACH((S == 32) ? 4096 : 256)
) u_seq_chk (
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
    .seq_ea_seed(seq_ea_seed),
    .seq_cd_neg(seq_cd_neg),
    .seq_cd_psnm(seq_cd_psnm),
    .scan_mode(scan_mode_q),
    .scan_showing(scan_mode_q && state_q == SEQ_CD_POS),
    .scan_done(scan_done),
    .scan_next(scan_next),
    .ea_center_fault(ea_center_fault),
    .seq_center_fault(seq_center_fault)
);
