+incdir+rtl/inline
rtl/inline/jice_inl_pkg.sv
rtl/inline/jice_inl_hold.sv
rtl/inline/jice_inl_intake.sv
rtl/inline/jice_inl_ingress.sv
rtl/inline/jice_inl_asm.sv
rtl/inline/jice_inl_result.sv
rtl/inline/jice_inl_egress.sv
rtl/inline/jice_inl.sv
