"""Builds and runs the ns_tmr_reg and ns_slot_sched benches, one pytest function per build."""

import sim


def run_tmr_reg(width, tmr_ctrl, reset_value, tag, async_reset=1):
    parameters = {"WIDTH": width, "TMR_CTRL": tmr_ctrl, "RESET_VALUE": reset_value}
    if not async_reset:
        parameters["ASYNC_RESET"] = 0
    sim.run(
        "ns_tmr_reg",
        "unit.tb_tmr_reg",
        parameters=parameters,
        tag=tag,
        seed=width * 10 + tmr_ctrl + 1 + (0 if async_reset else 50),
        extra_env={
            "NS_WIDTH": str(width),
            "NS_TMR_CTRL": str(tmr_ctrl),
            "NS_RESET_VALUE": str(reset_value),
            "NS_ASYNC_RESET": str(async_reset),
        },
    )


def test_tmr_reg_w1_tmr1():
    run_tmr_reg(1, 1, 1, "tmr_w1_t1")


def test_tmr_reg_w12_tmr1():
    run_tmr_reg(12, 1, 0xA5C, "tmr_w12_t1")


def test_tmr_reg_w1_tmr0():
    run_tmr_reg(1, 0, 1, "tmr_w1_t0")


def test_tmr_reg_w12_tmr0():
    run_tmr_reg(12, 0, 0x3C6, "tmr_w12_t0")


# ASYNC_RESET 0, as the memory address register has it: no reset, replicas hold at the
# assertion of rst_n and load and vote at every edge.
def test_tmr_reg_w12_tmr1_no_reset():
    run_tmr_reg(12, 1, 0xA5C, "tmr_w12_t1_nr", async_reset=0)


def test_tmr_reg_w1_tmr1_no_reset():
    run_tmr_reg(1, 1, 1, "tmr_w1_t1_nr", async_reset=0)


def test_tmr_reg_w12_tmr0_no_reset():
    run_tmr_reg(12, 0, 0x3C6, "tmr_w12_t0_nr", async_reset=0)


COMMON_SCHED_TESTS = ["schedule_and_sweep", "reset_mid_frame"]


def run_slot_sched(frame_len, depth, addr_w, tmr_ctrl, tag, seed, testcase, checkers=True):
    sim.run(
        "ns_slot_sched",
        "unit.tb_slot_sched",
        parameters={"FRAME_LEN": frame_len, "DEPTH": depth, "ADDR_W": addr_w, "TMR_CTRL": tmr_ctrl},
        tag=tag,
        seed=seed,
        testcase=testcase,
        checkers=checkers,
        extra_env={
            "NS_FRAME_LEN": str(frame_len),
            "NS_DEPTH": str(depth),
            "NS_ADDR_W": str(addr_w),
            "NS_TMR_CTRL": str(tmr_ctrl),
        },
    )


def test_slot_sched_init_d37_tmr1():
    run_slot_sched(4, 37, 6, 1, "sched_fl4_d37_t1", 111, ["initialization", "initialization_upsets"])


def test_slot_sched_init_d30_fl5_tmr0():
    run_slot_sched(5, 30, 5, 0, "sched_fl5_d30_t0", 112, ["initialization"])


def test_slot_sched_init_defaults():
    run_slot_sched(4, 4096, 12, 1, "sched_fl4_d4096_t1_init", 113,
                   ["initialization", "initialization_upsets"])


def test_slot_sched_defaults():
    run_slot_sched(4, 4096, 12, 1, "sched_fl4_d4096_t1", 101, COMMON_SCHED_TESTS + ["upsets_outvoted"])


def test_slot_sched_fl5_d3000_tmr1():
    run_slot_sched(5, 3000, 12, 1, "sched_fl5_d3000_t1", 102, COMMON_SCHED_TESTS + ["upsets_outvoted"])


def test_slot_sched_fl4_d4096_tmr0():
    run_slot_sched(4, 4096, 12, 0, "sched_fl4_d4096_t0", 103, COMMON_SCHED_TESTS)


def test_slot_sched_fl5_d3000_tmr0():
    run_slot_sched(5, 3000, 12, 0, "sched_fl5_d3000_t0", 104, COMMON_SCHED_TESTS)


# Without TMR an upset shifts the schedule, which the bound schedule checker would (rightly)
# report by stopping the simulation: this build leaves the checkers out.
def test_slot_sched_tmr0_upsets_shift():
    run_slot_sched(4, 4096, 12, 0, "sched_fl4_t0_upset", 105, ["upsets_shift_schedule"],
                   checkers=False)


def test_slot_sched_fl5_tmr0_upsets_shift():
    run_slot_sched(5, 3000, 12, 0, "sched_fl5_t0_upset", 106, ["upsets_shift_schedule"],
                   checkers=False)


# Illegal frame states (all zero, multi-hot) and out-of-range sweep pointers deposited into the
# replicas break the schedule and pointer-range assertions, which would (rightly) stop the
# simulation: these builds leave the checkers out.
def test_slot_sched_fl4_tmr0_ring_recovery():
    run_slot_sched(4, 4096, 12, 0, "sched_fl4_t0_ring", 107, ["frame_ring_self_correction"],
                   checkers=False)


def test_slot_sched_fl4_tmr1_ring_recovery():
    run_slot_sched(4, 4096, 12, 1, "sched_fl4_t1_ring", 108, ["frame_ring_self_correction"],
                   checkers=False)


def test_slot_sched_fl5_d3000_tmr0_ring_recovery():
    run_slot_sched(5, 3000, 12, 0, "sched_fl5_d3000_t0_ring", 109,
                   ["frame_ring_self_correction", "sweep_pointer_out_of_range"], checkers=False)


def test_slot_sched_fl5_d3000_tmr1_ring_recovery():
    run_slot_sched(5, 3000, 12, 1, "sched_fl5_d3000_t1_ring", 110,
                   ["frame_ring_self_correction", "sweep_pointer_out_of_range"], checkers=False)
