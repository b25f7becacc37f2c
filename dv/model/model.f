+incdir+dv/model
dv/model/jice_ref_pkg.sv
