rtl/tag/jice_tag.sv
