-F ../../rtl/fg_top.f
-F ../../rtl/fg_checkers.f
-F model.f
fg_tb_pkg.sv
tb_top.sv
