rtl/common/asap7/htm_ram_sp.v
rtl/common/asap7/htm_ram_sp_tiles.v
rtl/common/asap7/htm_ram_sp_macro.v
rtl/common/asap7/htm_ram_1r1w.v
rtl/common/asap7/htm_ram_1r1w_tiles.v
rtl/common/asap7/htm_ram_1r1w_macro.v
-f dv/models/models.f
dv/unit/ram_map/tb_ram_sp_check.sv
dv/unit/ram_map/tb_ram_1r1w_check.sv
dv/unit/ram_map/tb_htm_ram_map.sv
