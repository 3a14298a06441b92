"""Top-level tests of the memory initialization sweep, the corrected-bit index and syndrome on
the reports and the error counters: the defaults, the second configuration (DATA_W 16,
DEPTH 3000, FRAME_LEN 5, TMR_CTRL 0), nonzero INIT_DATA builds (two at and above 2**31),
short COUNT_W builds and the COUNT_W extremes 1 and 32."""

import json

import sim

DEFAULTS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1}
SMALL = {"DATA_W": 16, "DEPTH": 3000, "ADDR_W": 12, "FRAME_LEN": 5, "TMR_CTRL": 0}
INIT_MODULE = "top.tb_top_init"
REPORT_MODULE = "top.tb_top_report"
INIT_TESTS = ["test_init_power_up", "test_init_clients_and_requests_while_busy",
              "test_init_reset_mid"]
# The last initialization write and the reset-release cycle.
INIT_EDGE_TESTS = ["test_init_reset_after_busy_falls", "test_init_req_in_release_cycle"]
REPORT_TESTS = ["test_corr_bit_every_position", "test_uncorr_syndrome", "test_counter_clear"]


def env(parameters):
    return {"NS_TOP_PARAMS": json.dumps(parameters)}


def run(module, parameters, tag, seed, testcase):
    sim.run("nibble_scrub", module, parameters=parameters, tag=tag, seed=seed,
            extra_env=env(parameters), testcase=testcase)


def test_init_default():
    run(INIT_MODULE, DEFAULTS, "init_default", 31, INIT_TESTS + ["test_init_tmr_upsets"])


def test_init_small_init_data():
    run(INIT_MODULE, dict(SMALL, INIT_DATA=0xA5C3), "init_small_data", 32,
        INIT_TESTS + INIT_EDGE_TESTS)


def test_init_last_read_default():
    """The read granted in the last read slot before B: no write-back over INIT_CODEWORD."""
    run(INIT_MODULE, DEFAULTS, "init_last_read_default", 40,
        ["test_init_last_read_not_written_back"])


def test_init_last_read_small():
    run(INIT_MODULE, SMALL, "init_last_read_small", 41, ["test_init_last_read_not_written_back"])


def test_init_default_init_data():
    run(INIT_MODULE, dict(DEFAULTS, INIT_DATA=0x5A3C96E1), "init_default_data", 33,
        ["test_init_power_up"])


def test_report_default():
    run(REPORT_MODULE, DEFAULTS, "report_default", 34, REPORT_TESTS)


def test_report_small():
    run(REPORT_MODULE, SMALL, "report_small", 35, REPORT_TESTS)


def test_counter_saturation_default():
    run(REPORT_MODULE, dict(DEFAULTS, COUNT_W=3), "count_w3", 36, ["test_counter_saturation"])


def test_counter_saturation_small():
    run(REPORT_MODULE, dict(SMALL, COUNT_W=2), "count_w2_small", 37, ["test_counter_saturation"])


def test_count_w1_init_data_all_ones():
    """COUNT_W 1 and INIT_DATA 2**32-1: the one-bit counters saturate at 1; an initialization
    writes the all-ones data with its check bits, and a reset in the cycle after init_busy
    falls drops its last write."""
    run([INIT_MODULE, REPORT_MODULE], dict(DEFAULTS, COUNT_W=1, INIT_DATA=2 ** 32 - 1),
        "count_w1_data_ones", 38, ["test_init_reset_after_busy_falls", "test_counter_saturation"])


def test_count_w32_init_data_msb():
    """COUNT_W 32 and INIT_DATA 2**31 (the top data bit alone): the counters against the pulses
    with clears, and an initialization started by init_req in the reset-release cycle."""
    run([INIT_MODULE, REPORT_MODULE], dict(DEFAULTS, COUNT_W=32, INIT_DATA=2 ** 31),
        "count_w32_data_msb", 39, ["test_init_req_in_release_cycle", "test_counter_clear"])
