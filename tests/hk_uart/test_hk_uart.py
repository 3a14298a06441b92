"""Builds hk_uart at its parameter sets and runs the benches, one pytest function per build."""

import json
import resource
from contextlib import contextmanager

import pytest

import sim

RTL_LIST = "hk_uart/hk_uart.f"
CHK_LIST = "hk_uart/chk/chk.f"

DEFAULT = {}
# The Makefile's second configuration: few words, a narrow counter and period, odd parity with
# two stop bits, no TMR.
SMALL = {"NUM_HK": 3, "NUM_PULSE": 2, "CNT_W": 4, "PERIOD_W": 12, "PARITY": 2, "STOP_BITS": 2,
         "TMR_CTRL": 0}


# A Verilator build that runs away with memory (as 5.052 did on one construct at a single pulse
# input) fails in seconds under this cap instead of taking the machine's memory.
BUILD_MEMORY_CAP = 6 << 30


@contextmanager
def address_space_limit(num_bytes):
    """Caps the memory of the processes this one starts (the Verilator build among them)."""
    soft, hard = resource.getrlimit(resource.RLIMIT_AS)
    resource.setrlimit(resource.RLIMIT_AS, (num_bytes, hard))
    try:
        yield
    finally:
        resource.setrlimit(resource.RLIMIT_AS, (soft, hard))


def run(parameters, tag, module, seed, testcase=None, checkers=True, extra_env=None):
    with address_space_limit(BUILD_MEMORY_CAP):
        sim.run("hk_uart", module, parameters=parameters, tag=tag, seed=seed,
                testcase=testcase, checkers=checkers, rtl_list=RTL_LIST, chk_list=CHK_LIST,
                extra_env={"NS_HK_PARAMS": json.dumps(parameters), **(extra_env or {})})


DIRECTED = "hk_uart.tb_hk_directed"
BAUD = "hk_uart.tb_hk_baud"
RANDOM = "hk_uart.tb_hk_random"
RESET = "hk_uart.tb_hk_reset"


def test_default_directed():
    # The reset bench first: its first test is the simulation's, which starts from random flops.
    run(DEFAULT, "hk_directed", [RESET, DIRECTED], 301)


def test_default_random():
    run(DEFAULT, "hk_random", [RANDOM], 303)


# The two faster rates over a frame at the defaults (177,940 cycles at 115,200 baud); the two
# slower over a frame of one housekeeping word and one pulse count (130 bits, 677,083 cycles at
# 9,600 baud), which keeps the run short: the simulator manages about 60,000 cycles a second.
def test_default_baud_rates():
    run(DEFAULT, "hk_baud", [BAUD], 302,
        extra_env={"NS_HK_BAUD_RATES": json.dumps([115_200, 230_400])})


ONE_WORD = {"NUM_HK": 1, "NUM_PULSE": 1}


def test_one_word_slow_baud_rates():
    run(ONE_WORD, "hk_baud_one_word", [BAUD], 321,
        extra_env={"NS_HK_BAUD_RATES": json.dumps([9_600, 57_600])})


UPSETS = "hk_uart.tb_hk_upsets"


def test_default_upsets():
    run(DEFAULT, "hk_upsets", [UPSETS], 305,
        testcase=["tmr_registers_as_specified", "single_upset_every_bit"])


# Upsets that break rules the bound checkers watch (two replicas at once, control registers
# without TMR, unprotected registers): the design's own behaviour is shown on builds without
# them, against the model.
def test_default_upsets_unwatched():
    run(DEFAULT, "hk_upsets_nochk", [UPSETS], 306,
        testcase=["two_replicas_same_cycle", "unprotected_upsets", "random_state_recovers"],
        checkers=False)


def test_small_upsets_unwatched():
    run(SMALL, "hk_small_upsets_nochk", [UPSETS], 307,
        testcase=["tmr_registers_as_specified", "tmr0_upset_every_bit", "unprotected_upsets",
                  "random_state_recovers"], checkers=False)


# Each upset with the assertion that must report it, at the second configuration (no TMR).
TRIPS = {
    "trip_framer_mode": "u_hk_framer_chk.a_state_legal",
    "trip_byte_index": "u_hk_top_chk.a_frame_bits",
    "trip_frame_counter": "u_hk_framer_chk.a_frame_counter",
    "trip_period_counter": "u_hk_start_chk.a_period_count",
    "trip_bit_left": "u_hk_baud_chk.a_bit_length",
    "trip_divisor": "u_hk_baud_chk.a_bit_length",
    "trip_bit_step": "u_hk_tx_chk.a_char_end",
    "trip_shift_register": "u_hk_tx_chk.a_line_bit",
    "trip_pulse_counter": "u_hk_pulse_chk.gen_pulse[0].a_pulse_counted_once",
    "trip_pulse_sample": "u_hk_pulse_chk.gen_pulse[0].a_sample_held",
    "trip_overrun_counter": "u_hk_start_chk.a_overrun_count",
    "trip_tmr_err": "u_hk_framer_chk.gen_single.a_no_disagreement",
}


def test_small_checkers_trip():
    sim.run_expect_failures("hk_uart", "hk_uart.tb_hk_trips", TRIPS, parameters=SMALL,
                            tag="hk_small_trips", seed=308, rtl_list=RTL_LIST, chk_list=CHK_LIST,
                            extra_env={"NS_HK_PARAMS": json.dumps(SMALL)})


# The second configuration's functional runs: odd parity, two stop bits, a 4-bit counter that
# saturates within a frame, a 12-bit period, no TMR.
def test_small_functional():
    run(SMALL, "hk_small", [RESET, DIRECTED, RANDOM], 309)


# Every other parity and stop-bit build, with TMR, at a small frame.
PARITY_BUILDS = [(1, 1), (2, 1), (0, 2), (1, 2)]


@pytest.mark.parametrize("parity,stop_bits", PARITY_BUILDS)
def test_parity_build(parity, stop_bits):
    parameters = {"NUM_HK": 2, "NUM_PULSE": 3, "PARITY": parity, "STOP_BITS": stop_bits}
    run(parameters, f"hk_parity{parity}_stop{stop_bits}", [DIRECTED, RANDOM, UPSETS],
        310 + 2 * parity + stop_bits,
        testcase=["full_frame", "frames_at_every_parity_build", "back_to_back_at_frame_end",
                  "random_mixed", "single_upset_every_bit"])


# The largest frame: 32 words and 32 pulse inputs (137 bytes, an 8-bit byte index).
MAX = {"NUM_HK": 32, "NUM_PULSE": 32}


def test_max_frame():
    run(MAX, "hk_max", [DIRECTED, RANDOM, UPSETS], 320,
        testcase=["full_frame", "pulses_every_cycle", "random_mixed",
                  "tmr_registers_as_specified", "single_upset_every_bit"])
