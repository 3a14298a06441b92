"""Builds cfg_bank for the upsets outside the replicas and while rst_n is low: without the
checkers, where each upset must have the specification's effect; with them, where each upset
that breaks a watched rule must stop the simulation at that rule's assertion; and with them for
the upsets that break none."""

import json

import pytest

import sim
from cfg_bank.test_cfg_bank import CHK_LIST, CUSTOM, DEFAULT, RTL_LIST, model_params, run

MODULE = "cfg_bank.tb_cfg_unprotected"
UNPROTECTED = ["setup_flag_upset", "read_data_upset_in_read", "read_data_upset_idle",
               "sticky_upset_set", "sticky_upset_cleared", "counter_upset", "irq_upset"]
# No bound checker holds the status words, and replica upsets in reset break no rule.
WITH_CHECKERS = ["status_upset", "upsets_in_reset", "reset_in_read"]
# Passes without the checkers; with them, cb_mon_chk reports the disagreement seen in the last
# reset cycle as a missed count and sticky bit at the first edge out of reset.
LAST_RESET_CYCLE = "upset_in_last_reset_cycle"
# Each upset with the assertion that must report it.
TRIPS = {
    "setup_flag_upset": "u_cb_apb_chk.a_error_rule",
    "read_data_upset_in_read": "u_cb_apb_chk.gen_cfg",
    "read_data_upset_idle": "u_cb_apb_chk.a_prdata_outside_read",
    "sticky_upset_set": "u_cb_mon_chk.a_sticky_rise",
    "sticky_upset_cleared": "u_cb_mon_chk.a_sticky_fall",
    "counter_upset": "u_cb_mon_chk.a_count_step",
    "irq_upset": "u_cb_mon_chk.a_irq",
}


def test_unprotected_upsets():
    run(DEFAULT, "cb_unprotected_nochk", MODULE, 211,
        testcase=UNPROTECTED + WITH_CHECKERS + [LAST_RESET_CYCLE], checkers=False)


def test_unprotected_upsets_trip_checkers():
    sim.run_expect_failures("cfg_bank", MODULE, TRIPS, parameters=DEFAULT,
                            tag="cb_unprotected_trips", seed=212, rtl_list=RTL_LIST,
                            chk_list=CHK_LIST,
                            extra_env={"NS_CB_PARAMS": json.dumps(model_params(DEFAULT))})


def test_upsets_in_reset_default():
    run(DEFAULT, "cb_unprotected", MODULE, 213, testcase=WITH_CHECKERS)


def test_upsets_in_reset_custom_tables():
    run(CUSTOM, "cb_unprotected_custom", MODULE, 214, testcase=WITH_CHECKERS)


def test_upset_in_last_reset_cycle_with_checkers():
    run(DEFAULT, "cb_unprotected_last", MODULE, 215, testcase=[LAST_RESET_CYCLE])
