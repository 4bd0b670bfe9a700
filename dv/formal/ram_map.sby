[tasks]
rows2

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read -formal -D FORMAL kb_ram_1r1w_model.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v kb_ram_1r1w.v
read -formal -D FORMAL kb_ram_map_chk.sv ram_map.sv
prep -top ram_map

[files]
../../rtl/common/kb_ram_1r1w_model.v
../../rtl/common/fakeregfile_32x46.v
../../rtl/common/fakeregfile_64x64.v
../../rtl/common/fakeregfile_128x64.v
../../rtl/common/kb_ram_1r1w.v
../checkers/kb_ram_map_chk.sv
ram_map.sv
