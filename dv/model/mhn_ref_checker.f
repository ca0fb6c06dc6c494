-Irtl
-Idv/model
dv/model/mhn_ref_pkg.sv
dv/model/mhn_ref_checker.sv
