rtl/evt_builder/chk/eb_capture_chk.sv
rtl/evt_builder/chk/eb_arb_chk.sv
rtl/evt_builder/chk/eb_pack_chk.sv
rtl/evt_builder/chk/eb_fifo_chk.sv
rtl/evt_builder/chk/eb_top_chk.sv
rtl/evt_builder/chk/eb_ring_chk.sv
