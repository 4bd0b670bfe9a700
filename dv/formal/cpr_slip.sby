[tasks]
r64 bmc
r128 bmc
r256 bmc
r64_full cover
r128_full cover
r256_full cover

[options]
bmc: mode bmc
r64: depth 26
r128: depth 29
r256: depth 37
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
r64: read_slang -D FORMAL -I . -G REACH=64 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
r128: read_slang -D FORMAL -I . -G REACH=128 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
r256: read_slang -D FORMAL -I . -G REACH=256 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
r64_full: read_slang -D FORMAL -D COVER -I . -G REACH=64 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
r128_full: read_slang -D FORMAL -D COVER -I . -G REACH=128 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
r256_full: read_slang -D FORMAL -D COVER -I . -G REACH=256 kb_cordic_free.v kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v kb_cpr_turn.v kb_cpr_anchor.v kb_cpr_slip_buf.v kb_cpr_slip_checker.sv cpr_slip.sv --top cpr_slip
prep -top cpr_slip

[files]
../../rtl/include/kb_enums.vh
kb_cordic_free.v
../../rtl/common/kb_ram_1r1w_model.v
../../rtl/common/fakeregfile_32x46.v
../../rtl/common/fakeregfile_64x64.v
../../rtl/common/fakeregfile_128x64.v
../../rtl/common/kb_ram_1r1w.v
../../rtl/units/cpr/kb_cpr_turn.v
../../rtl/units/cpr/kb_cpr_anchor.v
../../rtl/units/cpr/kb_cpr_slip_buf.v
../checkers/kb_cpr_slip_checker.sv
cpr_slip.sv
