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
