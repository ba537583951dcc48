-f rtl/mzg.f
dv/models/fakeram7_2048x39.sv
dv/unit/regmap/regmap_dpi.c
dv/unit/regmap/tb_regmap.sv
