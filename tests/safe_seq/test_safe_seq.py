"""Builds safe_seq at its parameter sets and runs the benches, one pytest function per build."""

import json

import pytest

import sim
from safe_seq.wd_model import Params

RTL_LIST = "safe_seq/safe_seq.f"
CHK_LIST = "safe_seq/chk/chk.f"

DEFAULT = {}
# The bulk of the tests: a prescaler of 3 and 4-bit times, so that every time input runs from 0
# to its maximum (15 ticks, 46 cycles) in a few cycles; the other parameters at their defaults.
FAST = {"PRESCALE": 3, "TIME_W": 4}
# No prescaler flop, the widest times (65535 ticks, one a cycle), two fault inputs, a repeat
# limit of one (every fault goes straight to SAFE_ENTRY and ends latched), a 2-bit counter.
P1 = {"PRESCALE": 1, "TIME_W": 16, "NUM_FAULT": 2, "REPEAT_LIMIT": 1, "COUNT_W": 2}
# The other ends of the parameter ranges: 16 fault inputs (cause codes up to 31), the highest
# repeat limit, the widest counter, 1-bit times, and keys of the test's own.
WIDE = {"PRESCALE": 2, "TIME_W": 1, "NUM_FAULT": 16, "REPEAT_LIMIT": 15, "COUNT_W": 16,
        "KEY_A": "16'h0F0F", "KEY_B": "16'hF0F0", "EXIT_KEY": "16'h1111", "HV_KEY": "16'h2222",
        "GROUND_KEY": "16'h4444"}
# The Makefile's second configuration: no TMR.
SMALL = {"PRESCALE": 3, "TIME_W": 4, "NUM_FAULT": 3, "REPEAT_LIMIT": 2, "COUNT_W": 3,
         "TMR_CTRL": 0}

DIRECTED = "safe_seq.tb_wd_directed"
RANDOM = "safe_seq.tb_wd_random"
UPSETS = "safe_seq.tb_wd_upsets"
PLANTED = "safe_seq.tb_wd_planted"
RESET_EDGE = "safe_seq.tb_wd_reset_edge"


def env(parameters):
    return {"NS_WD_PARAMS": json.dumps(Params.from_dict(parameters).hdl())}


def run(parameters, tag, modules, seed, testcase=None, checkers=True):
    sim.run("safe_seq", modules, parameters=parameters, tag=tag, seed=seed, testcase=testcase,
            checkers=checkers, rtl_list=RTL_LIST, chk_list=CHK_LIST, extra_env=env(parameters))


DIRECTED_TESTS = ["reset_values", "window_edges", "key_alternation", "fault_inputs",
                  "several_faults_one_cycle", "safe_request", "safe_entry_sequence",
                  "exit_command", "hv_command", "repeat_latch", "cause_registers",
                  "counter_saturation", "times_at_zero_and_one", "times_at_maximum",
                  "time_inputs_change", "kick_with_fault"]
RANDOM_TESTS = ["random_traffic", "reset_in_every_state"]
UPSET_TESTS = ["upsets_every_bit_every_state"]


def test_fast():
    run(FAST, "wd_fast", [DIRECTED, RANDOM, UPSETS], 301,
        testcase=DIRECTED_TESTS + RANDOM_TESTS + UPSET_TESTS)


# A tick of 50,000 cycles: only the tests whose times are 0 or 1 tick.
def test_default():
    run(DEFAULT, "wd_default", [DIRECTED, UPSETS], 302,
        testcase=["reset_values", "times_at_zero_and_one", "upsets_every_bit_every_state"])


# rst_n asserted between two edges in ENTRY_RESET and LATCHED, the outputs probed inside the
# cycle: ctrl_rst_n low from the assertion through cycle 0, rising only at the edge ending it.
def test_reset_between_edges():
    run(DEFAULT, "wd_default_reset_edge", RESET_EDGE, 308,
        testcase=["reset_between_edges_in_reset_states"])


def test_p1():
    run(P1, "wd_p1", [DIRECTED, RANDOM, UPSETS], 303,
        testcase=["reset_values", "window_edges", "fault_inputs", "safe_entry_sequence",
                  "repeat_latch", "counter_saturation", "times_at_maximum", "random_traffic",
                  "reset_in_every_state", "upsets_every_bit_every_state"])


def test_wide():
    run(WIDE, "wd_wide", [DIRECTED, RANDOM, UPSETS], 304,
        testcase=["reset_values", "window_edges", "fault_inputs", "several_faults_one_cycle",
                  "safe_entry_sequence", "repeat_latch", "cause_registers",
                  "counter_saturation", "times_at_maximum", "custom_keys", "random_traffic",
                  "reset_in_every_state", "upsets_every_bit_every_state"])


def test_small():
    run(SMALL, "wd_small", [DIRECTED, RANDOM], 305, testcase=DIRECTED_TESTS + RANDOM_TESTS)


# States planted in every replica (illegal codes, jumps the sequencer never makes): without the
# checkers, each must have the specification's effect; with them, each breaks a rule that a
# bound checker guards and must stop the simulation at that checker's assertion.
@pytest.mark.parametrize("parameters,tag", [(FAST, "wd_fast"), (SMALL, "wd_small")])
def test_planted_states(parameters, tag):
    run(parameters, f"{tag}_nochk", PLANTED, 306, checkers=False)


TRIPS = {
    "trip_illegal_state": "u_wd_top_chk.a_state_legal",
    "trip_safe_left": "u_wd_formal_props_chk.a_safe_exit",
    "trip_latched_left": "u_wd_top_chk.a_latched_exit",
    "trip_readout_early": "u_wd_formal_props_chk.a_readout_after_ramp",
    "trip_reset_short": "u_wd_formal_props_chk.a_ctrl_rst_time",
    "trip_hv_without_command": "u_wd_top_chk.a_hv_rise",
    "trip_hv_flag_alone": "u_wd_top_chk.a_hv_flag",
    "trip_count_jump": "u_wd_top_chk.a_count_step",
    "trip_latched_entered": "u_wd_top_chk.a_latched_entry",
    "trip_first_cause": "u_wd_top_chk.a_first_cause",
    "trip_last_cause": "u_wd_top_chk.a_last_cause",
    "trip_seen_cleared": "u_wd_top_chk.a_seen_fall",
    "trip_upset_twice": "u_wd_tmr_chk.gen_tmr.a_upset_healed",
    "trip_ctrl_rst_between_edges": "u_wd_top_chk.a_ctrl_rst_rise_at_edge",
    "trip_cycle0_outputs": "u_wd_top_chk.a_cycle0_outputs",
}


def test_checkers_trip():
    sim.run_expect_failures("safe_seq", PLANTED, TRIPS, parameters=FAST, tag="wd_fast_trips",
                            seed=307, rtl_list=RTL_LIST, chk_list=CHK_LIST, extra_env=env(FAST))
