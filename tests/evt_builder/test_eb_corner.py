"""evt_builder corner builds: saturation of the loss counts (from loaded counts) and resets with
state pending, with the checkers bound, at the defaults and at the small configuration; a
readout pointer out of the ring; readout pointer moves that eb_top_chk must flag; single
upsets in the unprotected registers (without the checkers, which see the upset state); the
packer's saturation in its unit bench with its checker; and through nibble_scrub, the ring
wrapping at 4096 words and both counts saturating."""

import json

import sim
from evt_builder.test_evt_builder import CHK, DEFAULTS, RTL, SMALL, SYSTEM_TOP

CORNER = "evt_builder.tb_eb_corner"
COUNT_TESTS = ["test_pending_count_saturates", "test_lost_total_saturates",
               "test_reset_with_state_pending"]
UPSET_TESTS = ["test_capture_register_upsets", "test_fifo_storage_upsets",
               "test_level_and_flag_upsets"]
RD_PTR_MESSAGE = "eb_top_chk: rd_ptr moved backward or past the write pointer"


def run_corner(parameters, tag, seed, testcase, frame_len=4, checkers=True):
    bench = dict(parameters, TS_RESET=0, FRAME_LEN=frame_len)
    sim.run("evt_builder", CORNER, parameters=parameters, tag=tag, seed=seed,
            testcase=testcase, rtl_list=RTL, chk_list=CHK, checkers=checkers,
            extra_env={"NS_EB_PARAMS": json.dumps(bench)})


def test_corner_default():
    run_corner(DEFAULTS, "eb_corner", 71, COUNT_TESTS)


def test_corner_small():
    run_corner(SMALL, "eb_corner_small", 72, COUNT_TESTS + ["test_rd_ptr_out_of_ring"],
               frame_len=5)


def test_corner_upsets():
    run_corner(DEFAULTS, "eb_corner_free", 73, UPSET_TESTS, checkers=False)


def test_corner_rd_ptr_violations():
    """Each run must stop on eb_top_chk's readout-pointer assertion."""
    bench = dict(SMALL, TS_RESET=0, FRAME_LEN=5)
    sim.run_expect_failures("evt_builder", CORNER,
                            {"test_rd_ptr_backward": RD_PTR_MESSAGE,
                             "test_rd_ptr_past_write": RD_PTR_MESSAGE},
                            parameters=SMALL, tag="eb_corner_fail", seed=74, rtl_list=RTL,
                            chk_list=CHK, extra_env={"NS_EB_PARAMS": json.dumps(bench)})


def test_corner_packer():
    sim.run("eb_packer", "evt_builder.tb_eb_corner_pack", parameters={"NUM_CH": 16,
                                                                      "TMR_CTRL": 1},
            tag="pack_corner", seed=75, testcase=["test_counts_saturate_checked"],
            rtl_list=RTL, chk_list=CHK, extra_env={"NS_NUM_CH": "16", "NS_TMR_CTRL": "1"})


SYSTEM_CORNER_TESTS = ["test_ring_wraps_through_nibble_scrub",
                       "test_counts_saturate_through_nibble_scrub"]


def run_corner_system(parameters, scrub, tag, seed):
    """As the integration builds: nibble_scrub's files join evt_builder's."""
    ours = set(sim.file_list(RTL))
    others = [path for path in sim.file_list("rtl.f") + sim.file_list("chk.f")
              if path not in ours]
    build = dict(parameters, **scrub)
    sim.run("eb_scrub_system", "evt_builder.tb_eb_corner_system", parameters=build, tag=tag,
            seed=seed, testcase=SYSTEM_CORNER_TESTS, rtl_list=RTL, chk_list=CHK,
            extra_sources=others + [sim.REPO / SYSTEM_TOP],
            extra_env={"NS_EB_PARAMS": json.dumps(dict(build, TS_RESET=0))})


def test_corner_system_default():
    run_corner_system(DEFAULTS, {"DEPTH": 4096, "FRAME_LEN": 4}, "eb_corner_system", 81)


def test_corner_system_small():
    run_corner_system(dict(SMALL, BUF_DEPTH=300, ADDR_W=12), {"DEPTH": 4096, "FRAME_LEN": 5},
                      "eb_corner_system_small", 82)
