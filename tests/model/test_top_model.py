"""Checks of the top-level model against cases the specification states outright, without a
simulator: the read granted in the last read slot before B writes nothing back, mem_addr is 0
after slots that issue nothing, and mem_addr holds in the cycle in which rst_n falls and is 0
from the next edge, unknown before the first one."""

import pytest

from model import hsiao
from model.sram import Sram
from model.top_model import READ_LAT, TopModel

DEFAULTS = {"data_w": 32, "depth": 4096, "addr_w": 12, "frame_len": 4, "tmr_ctrl": 1}
SMALL = {"data_w": 16, "depth": 3000, "addr_w": 12, "frame_len": 5, "tmr_ctrl": 0}


class Run:
    """The model and a behavioural SRAM, clocked together; outputs kept per spec cycle."""

    def __init__(self, config, seed):
        self.model = TopModel(**config)
        self.sram = Sram(config["depth"], self.model.code_w, seed, init="codewords",
                         encode_fn=self.model.encode, data_w=config["data_w"])
        self.rdata = self.sram.rdata
        self.tick = 0
        self.outs = {}                  # spec cycle -> outputs

    def cycle(self, rst_n=1, **inputs):
        spec = self.model.cycle_no if rst_n else None
        outs = self.model.cycle(rst_n, mem_rdata=self.rdata, **inputs)
        self.rdata = self.sram.clock(self.tick, outs["mem_en"], outs["mem_we"], outs["mem_addr"],
                                     outs["mem_wdata"])
        self.tick += 1
        if spec is not None:
            self.outs[spec] = outs
        return outs

    def start(self):
        for _ in range(2):
            self.cycle(rst_n=0)
        self.cycle()                    # the release cycle
        assert self.model.cycle_no == 0


@pytest.mark.parametrize("config", [DEFAULTS, SMALL], ids=["defaults", "alt"])
def test_last_read_of_initialization_not_written_back(config):
    run = Run(config, seed=5)
    run.start()
    model, depth, frame_len = run.model, config["depth"], config["frame_len"]
    last_addr = depth - 1
    data = 0x5A5A & ((1 << config["data_w"]) - 1)
    run.sram.words[last_addr] = model.encode(data) ^ (1 << 3)
    start = 3                           # phase 3, init_busy low
    first = start + frame_len           # the next write-back slot
    last = first + (depth - 1) * frame_len
    if config is DEFAULTS:
        assert (first, last) == (7, 16387)
    grant = last - 2                    # the read slot of B's frame
    for spec in range(last + 8 * frame_len):
        outs = run.cycle(init_req=int(spec == start), rd_req=int(spec == grant),
                         rd_addr=last_addr, scrub_en=1)
        if spec == grant:
            assert outs["rd_gnt"] and outs["init_busy"]
    assert not run.outs[grant + 4]["init_busy"], "the result should leave S after init_busy fell"
    response = run.outs[grant + READ_LAT]
    assert (response["rd_valid"], response["rd_data"], response["rd_corrected"]) == (1, data, 1)
    writes = [(spec, outs["mem_addr"]) for spec, outs in run.outs.items()
              if outs["mem_en"] and outs["mem_we"] and spec > last + 1]
    assert not writes, f"writes after the last initialization write: {writes}"
    assert run.sram.words[last_addr] == model.init_codeword
    assert not [event for event in model.events if event[0] == "enqueue" and event[1] > start]


@pytest.mark.parametrize("config", [DEFAULTS, SMALL], ids=["defaults", "alt"])
def test_idle_slots_give_address_zero(config):
    run = Run(config, seed=6)
    run.start()
    frame_len, depth = config["frame_len"], config["depth"]
    oor = depth < 2 ** config["addr_w"]
    checked = 0
    for spec in range(40 * frame_len):
        phase = spec % frame_len
        # Every source drives a nonzero address without a request, or one at or above DEPTH.
        wr_req = int(oor and spec % (3 * frame_len) == 0)
        rd_req = int(oor and spec % (3 * frame_len) == 1)
        outs = run.cycle(wr_req=wr_req, wr_addr=depth if wr_req else 0x2A5, rd_req=rd_req,
                         rd_addr=2 ** config["addr_w"] - 1 if rd_req else 0x5A3,
                         scrub_en=int(spec < 12 * frame_len))
        if spec and not outs["mem_en"]:
            assert outs["mem_addr"] == 0, f"cycle {spec}, phase {phase}: {outs['mem_addr']:#x}"
            checked += 1
    assert run.model.ptr != 0 and checked > 30 * frame_len


def test_reset_holds_address_then_zero():
    run = Run(DEFAULTS, seed=7)
    power_up = run.model.power_up_outputs()
    assert power_up["mem_addr"] is None and power_up["mem_en"] == 0 and power_up["mem_we"] == 0
    run.start()
    codeword = run.model.encode(0x1234)
    for spec in range(5):
        outs = run.cycle(wr_req=int(spec == 4), wr_addr=0x2A5, wr_data=0x1234)
    assert outs["wr_gnt"]
    # The write's pins cycle, with rst_n falling in it: enables low, address and data held.
    held = run.cycle(rst_n=0)
    assert (held["mem_en"], held["mem_we"], held["mem_addr"], held["mem_wdata"]) == \
        (0, 0, 0x2A5, codeword)
    after = run.cycle(rst_n=0)
    assert (after["mem_en"], after["mem_addr"], after["mem_wdata"]) == (0, 0, codeword)
    assert not [access for access in run.sram.accesses if access[2] == 0x2A5]
    assert hsiao.encode(0x1234, 32) == codeword
