+incdir+.
fg_model_pkg.sv
