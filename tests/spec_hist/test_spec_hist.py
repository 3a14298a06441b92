"""Builds spec_hist at its two parameter sets and runs the benches against the model, one pytest
function per build and group of cocotb tests."""

import json

import sim

RTL_LIST = "spec_hist/spec_hist.f"
CHK_LIST = "spec_hist/chk/chk.f"

DEFAULT = {}
# The Makefile's second configuration: a narrow value, 40 bins, an 8-bit bin counter that
# saturates after 255 events, no TMR.
SMALL = {"VALUE_W": 10, "NUM_BINS": 40, "BIN_COUNT_W": 8, "TMR_CTRL": 0}

DIRECTED = "spec_hist.tb_sh_directed"
RANDOM = "spec_hist.tb_sh_random"
UPSETS = "spec_hist.tb_sh_upsets"

DIRECTED_TESTS = ["random_initial_state", "clear_from_random_ram", "pipeline_depth_on_the_pins",
                  "same_bin_every_cycle", "bin_repeating_at_every_distance", "all_bins_once",
                  "mapping_at_limits", "saturation", "period_end_with_events_in_flight",
                  "held_swap_and_late_flag", "readout_without_back_pressure",
                  "readout_with_random_back_pressure", "readout_back_pressure_patterns",
                  "readout_control_fields", "reset_in_every_state",
                  "forwarding_distances_across_swap"]


def run(parameters, tag, module, seed, testcase=None, checkers=True):
    sim.run("spec_hist", module, parameters=parameters, tag=tag, seed=seed, testcase=testcase,
            checkers=checkers, rtl_list=RTL_LIST, chk_list=CHK_LIST,
            extra_env={"NS_SH_PARAMS": json.dumps(parameters)})


RANDOM_TESTS = ["uniform_full_rate", "peak_full_rate", "bursts_full_rate", "pairs_full_rate",
                "uniform_with_gaps", "peak_with_gaps", "bursts_with_gaps"]
SRAM_UPSET_TESTS = ["sram_single_bit_upsets", "sram_double_bit_upsets",
                    "sram_mixed_upsets_with_gaps", "sram_upset_every_bit_of_one_word"]
# Upsets of the read data registers, stage C's raw word and the readout's Y raw word.
REGISTER_UPSET_TESTS = ["c_raw_word_upsets", "ro_raw_word_upsets"]
# A short bin counter to saturate.
SMALL_UPSET_TESTS = ["single_error_in_saturated_bin"]
TMR_TESTS = ["tmr_replica_upsets_every_bit", "tmr_two_replicas_different_cycles"]
PROTOCOL = "spec_hist.tb_sh_protocol"
# States only an upset makes with TMR_CTRL = 0 break the bank-control rules the checkers hold,
# and a broken source trips them: both run on a build without the checkers.
NO_CHECKER_TESTS = ["broken_source_safe", "illegal_states_without_tmr", "period_number_wraps"]
# Each broken source rule, with the bound checker's assertion that must report it.
TRIPS = {
    "dropped_offer": "sh_io_chk: in_valid dropped or in_value changed before in_ready",
    "changed_offer": "sh_io_chk: in_valid dropped or in_value changed before in_ready",
}


# One build per pytest function (its own tag, so that parallel workers never share a build
# folder); the defaults in three simulations, the small set in one.
def test_default_directed():
    run(DEFAULT, "sh_default_directed", DIRECTED, 301,
        testcase=[name for name in DIRECTED_TESTS if name != "saturation"])


# A 24-bit counter cannot be run to its maximum in a test: the bench loads one bin near it
# through the RAM word, which the checkers (keeping every word's count from the write pins)
# rightly reject; the small build saturates for real with them.
def test_default_saturation_without_checkers():
    run(DEFAULT, "sh_default_nochk", DIRECTED, 305, testcase=["saturation"], checkers=False)


def test_default_random():
    run(DEFAULT, "sh_default_random", RANDOM, 311, testcase=RANDOM_TESTS)


def test_default_upsets():
    run(DEFAULT, "sh_default_upsets", UPSETS, 321,
        testcase=SRAM_UPSET_TESTS + REGISTER_UPSET_TESTS + TMR_TESTS)


def test_small():
    run(SMALL, "sh_small", [DIRECTED, RANDOM, UPSETS], 302,
        testcase=DIRECTED_TESTS + RANDOM_TESTS + SRAM_UPSET_TESTS + REGISTER_UPSET_TESTS
        + SMALL_UPSET_TESTS)


def test_small_without_checkers():
    run(SMALL, "sh_small_nochk", PROTOCOL, 331, testcase=NO_CHECKER_TESTS, checkers=False)


def test_small_checkers_trip():
    sim.run_expect_failures("spec_hist", PROTOCOL, TRIPS, parameters=SMALL,
                            tag="sh_small_trips", seed=332, rtl_list=RTL_LIST,
                            chk_list=CHK_LIST, extra_env={"NS_SH_PARAMS": json.dumps(SMALL)})


