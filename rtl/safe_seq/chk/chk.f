# safe_seq bound checkers, one file per checker module
rtl/safe_seq/chk/wd_top_chk.sv
rtl/safe_seq/chk/wd_tmr_chk.sv
rtl/safe_seq/chk/wd_formal_props_chk.sv
rtl/safe_seq/chk/wd_vote_chk.sv
