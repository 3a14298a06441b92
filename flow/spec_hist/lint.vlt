`verilator_config
// spec_hist reads nibble_scrub's package for the Hsiao code functions only;
// its frame, slot and write-back constants belong to nibble_scrub, which uses
// them, and stay unused here.
lint_off -rule UNUSEDPARAM -file "*/ns_pkg.sv"
