+incdir+dv/model
dv/model/jice_ref_pkg.sv
dv/model/jice_ref_spec_check.sv
