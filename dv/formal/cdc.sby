[tasks]
bundle_ack2 bundle
bundle_ack3 bundle
pulse

[options]
multiclock on
bundle: mode prove
pulse: mode bmc
pulse: depth 60

[engines]
bundle: abc pdr
pulse: abc bmc3

[script]
read -formal -D FORMAL kb_rst_sync.v kb_bit_sync.v kb_bundle_cdc.v kb_pulse_cdc.v
bundle: read -formal -D FORMAL kb_bundle_cdc_chk.sv cdc_bundle.sv
bundle_ack2: chparam -set ACK_STAGES 2 cdc_bundle
bundle_ack3: chparam -set ACK_STAGES 3 cdc_bundle
bundle: prep -top cdc_bundle
pulse: read -formal -D FORMAL kb_pulse_cdc_chk.sv cdc_pulse.sv
pulse: prep -top cdc_pulse

[files]
../../rtl/common/kb_rst_sync.v
../../rtl/common/kb_bit_sync.v
../../rtl/common/kb_bundle_cdc.v
../../rtl/common/kb_pulse_cdc.v
../checkers/kb_bundle_cdc_chk.sv
../checkers/kb_pulse_cdc_chk.sv
cdc_bundle.sv
cdc_pulse.sv
