# spec_hist bound checkers
rtl/spec_hist/chk/sh_io_chk.sv
rtl/spec_hist/chk/sh_mem_chk.sv
rtl/spec_hist/chk/sh_ctrl_chk.sv
