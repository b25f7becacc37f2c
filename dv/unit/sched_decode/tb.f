dv/unit/sched_decode/tb_jice_sched_decode.sv
