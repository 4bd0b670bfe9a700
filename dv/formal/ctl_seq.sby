[tasks]
exits
trials
bound

[options]
exits: mode prove
bound: mode bmc
bound: depth 210
trials: mode bmc
trials: depth 80

[engines]
exits: abc pdr
bound: abc bmc3
trials: abc bmc3

[script]
read -formal -D FORMAL -I. kb_ctl_scan.v kb_ctl_seq.v
read -formal -D FORMAL kb_ctl_seq_step_chk.sv ctl_seq.sv
trials: chparam -set CD_UNITS 1 ctl_seq
prep -top ctl_seq
exits: chformal -remove kb_ctl_seq_step_chk/a_cd_bound kb_ctl_seq_step_chk/a_step_bound kb_ctl_seq_step_chk/a_timeout_due
bound: chformal -remove kb_ctl_seq_step_chk/a_cd_bound kb_ctl_seq_step_chk/a_state_legal kb_ctl_seq_step_chk/a_idle_exit kb_ctl_seq_step_chk/a_wait_exit kb_ctl_seq_step_chk/a_track_exit kb_ctl_seq_step_chk/a_disable_idle
trials: chformal -remove kb_ctl_seq_step_chk/a_step_bound kb_ctl_seq_step_chk/a_timeout_due kb_ctl_seq_step_chk/a_state_legal kb_ctl_seq_step_chk/a_idle_exit kb_ctl_seq_step_chk/a_wait_exit kb_ctl_seq_step_chk/a_track_exit kb_ctl_seq_step_chk/a_disable_idle

[files]
../../rtl/include/kb_build.vh
../../rtl/include/kb_enums.vh
../../rtl/include/kb_regs.vh
../../rtl/units/ctl/kb_ctl_scan.v
../../rtl/units/ctl/kb_ctl_seq.v
../checkers/kb_ctl_seq_step_chk.sv
ctl_seq.sv
