-F ../../rtl/fg_top.f
-F ../../rtl/fg_checkers.f
-F model.f
+incdir+tests
fg_tb_pkg.sv
tb_top.sv
