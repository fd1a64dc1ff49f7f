../../rtl/fg_pkg.sv
../../rtl/fg_satdet_pkg.sv
fg_top_gates.sv
-F ../tb/model.f
+incdir+../tb/tests
../tb/fg_tb_pkg.sv
../tb/tb_top.sv
