`verilator_config
// keep one copy of each repeated block in the simulation model, to bound build time
no_inline -module "kb_cpr_score"
no_inline -module "kb_cpr_winner"
no_inline -module "kb_cpr_dd"
no_inline -module "kb_cpr_window"
no_inline -module "kb_cpr_unwrap"
no_inline -module "kb_cpr_anchor"
no_inline -module "kb_cmul"
no_inline -module "kb_fr_phasor"
