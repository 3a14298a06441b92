"""Top-level nibble_scrub builds: the defaults, and DATA_W 16 / DEPTH 3000 / FRAME_LEN 5 /
TMR_CTRL 0 with out-of-range addresses and idle phases."""

import json

import sim

DEFAULTS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1}
SMALL = {"DATA_W": 16, "DEPTH": 3000, "ADDR_W": 12, "FRAME_LEN": 5, "TMR_CTRL": 0}
DROP_MESSAGE = "ns_top_chk: wr_req, wr_addr, wr_data or wr_inject changed before wr_gnt"
HAZARDS = ["test_write_cancels_writeback", "test_double_error_then_overwrite",
           "test_two_errors_one_frame", "test_queue_overflow"]


def env(parameters):
    return {"NS_TOP_PARAMS": json.dumps(parameters)}


def test_top_default():
    sim.run("nibble_scrub", ["top.tb_top", "top.tb_top_hazard"], parameters=DEFAULTS,
            tag="top_default", extra_env=env(DEFAULTS),
            testcase=["test_write_then_read", "test_random_traffic", "test_single_bit_upsets",
                      "test_double_bit_upsets", "test_upsets_mid_frame", "test_write_inject",
                      "test_full_sweep", "test_reset_mid_frame"] + HAZARDS + [
                      "test_reset_pending_writeback_with_upset", "test_tmr_upsets_under_traffic"])


def test_top_small():
    sim.run("nibble_scrub", ["top.tb_top", "top.tb_top_hazard"], parameters=SMALL,
            tag="top_small", extra_env=env(SMALL),
            testcase=["test_random_traffic", "test_out_of_range"] + HAZARDS)


def test_top_dropped_request():
    sim.run_expect_failure("nibble_scrub", "top.tb_top_drop", DROP_MESSAGE, parameters=DEFAULTS,
                           tag="top_drop", extra_env=env(DEFAULTS))
