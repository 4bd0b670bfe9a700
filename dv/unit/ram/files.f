rtl/common/kb_ram_1r1w_model.v
rtl/common/kb_ram_1r1w.v
dv/checkers/kb_ram_map_chk.sv
dv/unit/ram/tb_ram.sv
