"""Top-level nibble_scrub builds: the defaults, and DATA_W 16 / DEPTH 3000 / FRAME_LEN 5 /
TMR_CTRL 0 with out-of-range addresses and idle phases."""

import json

import sim

DEFAULTS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1}
SMALL = {"DATA_W": 16, "DEPTH": 3000, "ADDR_W": 12, "FRAME_LEN": 5, "TMR_CTRL": 0}
DROP_MODULE = "top.tb_top_drop"
# Each violation in its own simulation: the top checker's message, then the bench's line that
# the cycles of the violating request, checked before the abort, carried no grant.
DROP_CASES = {
    "test_dropped_write": [
        "ns_top_chk: wr_req, wr_addr, wr_data or wr_inject changed before wr_gnt",
        "dropped write request: no wr_gnt in spec cycles"],
    "test_dropped_read": ["ns_top_chk: rd_req or rd_addr changed before rd_gnt",
                          "dropped read request: no rd_gnt in spec cycles"],
    "test_changed_read_address": ["ns_top_chk: rd_req or rd_addr changed before rd_gnt",
                                  "changed read address: no rd_gnt in spec cycles"],
}
HAZARDS = ["test_write_cancels_writeback", "test_double_error_then_overwrite",
           "test_two_errors_one_frame", "test_queue_overflow", "test_queue_fill_random"]
# Tests that hold for any legal parameter set.
GENERIC = ["test_write_then_read", "test_random_traffic", "test_single_bit_upsets",
           "test_double_bit_upsets", "test_upsets_mid_frame", "test_write_inject",
           "test_full_sweep", "test_reset_mid_frame"]


def env(parameters):
    return {"NS_TOP_PARAMS": json.dumps(parameters)}


def test_top_default():
    sim.run("nibble_scrub", ["top.tb_top", "top.tb_top_hazard"], parameters=DEFAULTS,
            tag="top_default", seed=1, extra_env=env(DEFAULTS),
            testcase=GENERIC + HAZARDS + [
                "test_reset_pending_writeback_with_upset", "test_tmr_upsets_under_traffic"])


def test_top_small():
    sim.run("nibble_scrub", ["top.tb_top", "top.tb_top_hazard"], parameters=SMALL,
            tag="top_small", seed=2, extra_env=env(SMALL),
            testcase=GENERIC + ["test_out_of_range"] + HAZARDS)


def test_top_dropped_request():
    sim.run_expect_failures("nibble_scrub", DROP_MODULE, DROP_CASES, parameters=DEFAULTS,
                            tag="top_drop", seed=3, extra_env=env(DEFAULTS))


def test_top_dropped_request_small():
    sim.run_expect_failures("nibble_scrub", DROP_MODULE, DROP_CASES, parameters=SMALL,
                            tag="top_drop_small", seed=4, extra_env=env(SMALL))


def test_top_dropped_request_ignored():
    """The same violations without the checkers: the run goes on and shows them ignored."""
    for tag, parameters, seed in (("top_drop_free", DEFAULTS, 5),
                                  ("top_drop_free_small", SMALL, 6)):
        sim.run("nibble_scrub", DROP_MODULE, parameters=parameters, tag=tag, seed=seed,
                checkers=False, extra_env=env(parameters), testcase=list(DROP_CASES))


PINS_MODULE = "top.tb_top_pins"
PINS_TESTS = ["test_reset_mid_cycle_holds_address", "test_idle_slot_address_zero"]


def test_top_pins_default():
    """mem_addr at a reset asserted in mid-cycle and after slots that issue nothing."""
    sim.run("nibble_scrub", PINS_MODULE, parameters=DEFAULTS, tag="top_pins_default", seed=12,
            extra_env=env(DEFAULTS), testcase=PINS_TESTS)


def test_top_pins_small():
    sim.run("nibble_scrub", PINS_MODULE, parameters=SMALL, tag="top_pins_small", seed=13,
            extra_env=env(SMALL), testcase=PINS_TESTS)
