"""Top-level nibble_scrub soak, hazard-window and scrub-pause tests: the defaults, and DATA_W 16 /
DEPTH 3000 / FRAME_LEN 5 / TMR_CTRL 0 for the hazard and pause tests and one soak seed."""

import json

import sim

DEFAULTS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1}
SMALL = {"DATA_W": 16, "DEPTH": 3000, "ADDR_W": 12, "FRAME_LEN": 5, "TMR_CTRL": 0}
MODULE = "top.tb_top_soak"


def env(parameters):
    return {"NS_TOP_PARAMS": json.dumps(parameters)}


def test_soak_default():
    sim.run("nibble_scrub", MODULE, parameters=DEFAULTS, tag="soak_default_long", seed=7,
            extra_env=env(DEFAULTS), testcase=["test_soak", "test_soak_busy"])


def test_hazard_scrub_pause_default():
    sim.run("nibble_scrub", MODULE, parameters=DEFAULTS, tag="soak_default_short", seed=8,
            extra_env=env(DEFAULTS), testcase=["test_hazard_every_write_slot", "test_scrub_pause"])


def test_hazard_scrub_pause_small():
    sim.run("nibble_scrub", MODULE, parameters=SMALL, tag="soak_small", seed=9,
            extra_env=env(SMALL),
            testcase=["test_soak", "test_hazard_every_write_slot", "test_scrub_pause"])
