+incdir+rtl/fmt
rtl/fmt/jice_fmt_pkg.sv
rtl/fmt/jice_fmt_tags.sv
rtl/fmt/jice_fmt_rdreq.sv
rtl/fmt/jice_fmt_blk.sv
rtl/fmt/jice_fmt_iv_hash.sv
rtl/fmt/jice_fmt_prep.sv
rtl/fmt/jice_fmt_item.sv
rtl/fmt/jice_fmt.sv
