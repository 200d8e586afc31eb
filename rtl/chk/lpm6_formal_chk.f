rtl/chk/chn_lpm6_formal_pkg.sv
rtl/chk/chn_lpm6_rr_count.sv
rtl/chk/chn_lpm6_upd_formal_chk.sv
rtl/chk/chn_lpm6_ram_token_chk.sv
rtl/chk/chn_lpm6_merge_commit_chk.sv
rtl/chk/chn_lpm6_alloc_formal_chk.sv
rtl/chk/chn_lpm6_formal_bind.sv
