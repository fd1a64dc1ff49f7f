../../rtl/fg_pkg.sv
-F ../tb/model.f
tb_model.sv
