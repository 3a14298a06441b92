"""Builds hk_uart at its parameter sets and runs the benches, one pytest function per build."""

import json

import sim

RTL_LIST = "hk_uart/hk_uart.f"
CHK_LIST = "hk_uart/chk/chk.f"

DEFAULT = {}
# The Makefile's second configuration: few words, a narrow counter and period, odd parity with
# two stop bits, no TMR.
SMALL = {"NUM_HK": 3, "NUM_PULSE": 2, "CNT_W": 4, "PERIOD_W": 12, "PARITY": 2, "STOP_BITS": 2,
         "TMR_CTRL": 0}


def run(parameters, tag, module, seed, testcase=None, checkers=True):
    sim.run("hk_uart", module, parameters=parameters, tag=tag, seed=seed, testcase=testcase,
            checkers=checkers, rtl_list=RTL_LIST, chk_list=CHK_LIST,
            extra_env={"NS_HK_PARAMS": json.dumps(parameters)})


DIRECTED = "hk_uart.tb_hk_directed"
BAUD = "hk_uart.tb_hk_baud"
RANDOM = "hk_uart.tb_hk_random"
RESET = "hk_uart.tb_hk_reset"


def test_default_directed():
    run(DEFAULT, "hk_directed", [DIRECTED], 301)


def test_default_random():
    run(DEFAULT, "hk_random", [RANDOM], 303)


def test_default_baud_rates():
    run(DEFAULT, "hk_default", [BAUD], 302)


def test_default_reset():
    run(DEFAULT, "hk_reset", [RESET], 304)


UPSETS = "hk_uart.tb_hk_upsets"


def test_default_upsets():
    run(DEFAULT, "hk_upsets", [UPSETS], 305,
        testcase=["tmr_registers_as_specified", "single_upset_every_bit"])


# Upsets that break rules the bound checkers watch (two replicas at once, control registers
# without TMR, unprotected registers): the design's own behaviour is shown on builds without
# them, against the model.
def test_default_upsets_unwatched():
    run(DEFAULT, "hk_upsets_nochk", [UPSETS], 306,
        testcase=["two_replicas_same_cycle", "unprotected_upsets"], checkers=False)


def test_small_upsets_unwatched():
    run(SMALL, "hk_small_upsets_nochk", [UPSETS], 307,
        testcase=["tmr_registers_as_specified", "tmr0_upset_every_bit", "unprotected_upsets"],
        checkers=False)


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
