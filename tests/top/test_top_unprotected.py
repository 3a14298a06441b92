"""Upsets in nibble_scrub's unprotected report registers and counters, in builds without the
checkers (the upsets break the report and counter rules the checkers assert): the defaults at
COUNT_W 32, and the second configuration (DATA_W 16, DEPTH 3000, FRAME_LEN 5, TMR_CTRL 0) at
COUNT_W 1, where an upset of a counter's one bit is an upset to all ones."""

import json

import sim

DEFAULTS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1}
SMALL = {"DATA_W": 16, "DEPTH": 3000, "ADDR_W": 12, "FRAME_LEN": 5, "TMR_CTRL": 0}
MODULE = "top.tb_top_unprotected"


def run(parameters, tag, seed):
    sim.run("nibble_scrub", MODULE, parameters=parameters, tag=tag, seed=seed, checkers=False,
            extra_env={"NS_TOP_PARAMS": json.dumps(parameters)},
            testcase=["test_unprotected_upsets"])


def test_unprotected_upsets_default_count_w32():
    run(dict(DEFAULTS, COUNT_W=32), "unprot_count_w32", 51)


def test_unprotected_upsets_small_count_w1():
    run(dict(SMALL, COUNT_W=1), "unprot_small_count_w1", 52)
