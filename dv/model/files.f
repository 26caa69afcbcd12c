+incdir+rtl/include
+incdir+dv/model
rtl/pkg/slp_pkg.sv
dv/model/slp_model_pkg.sv
dv/model/model_selftest.sv
