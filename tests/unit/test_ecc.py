"""Unit tests of the ECC units at every tested width: Hsiao encoder and decoder, and the
correction pipeline with and without TMR."""

import pytest

import sim

WIDTHS = [8, 16, 32, 64]
DECODER_TESTS = ["decoder_every_single_and_double_error", "decoder_three_or_more_errors",
                 "decoder_every_syndrome"]
PIPE_TESTS = ["back_to_back_reads", "sparse_reads_and_snoops", "snoop_clears_wb_ok_in_c_and_s",
              "invalid_snoop_keeps_wb_ok", "reset_mid_pipeline",
              "corr_bit_and_syndrome_every_position"]


@pytest.mark.parametrize("data_w", WIDTHS)
def test_hsiao_enc(data_w):
    sim.run("ns_hsiao_enc", "unit.tb_hsiao", parameters={"DATA_W": data_w},
            tag=f"enc_w{data_w}", testcase=["encoder_matches_model"])


@pytest.mark.parametrize("data_w", WIDTHS)
def test_hsiao_dec(data_w):
    sim.run("ns_hsiao_dec", "unit.tb_hsiao", parameters={"DATA_W": data_w},
            tag=f"dec_w{data_w}", testcase=DECODER_TESTS)


# Every tested width; ADDR_W from a small memory at DATA_W 8 to a wide one at 64, so the
# token and result layouts change with both.
@pytest.mark.parametrize("data_w, addr_w, tmr_ctrl",
                         [(8, 7, 1), (16, 6, 0), (32, 12, 1), (64, 16, 0)],
                         ids=["w8_tmr1", "w16_tmr0", "w32_tmr1", "w64_tmr0"])
def test_ecc_pipe(data_w, addr_w, tmr_ctrl):
    # Upsets into single replicas exist only where there are three of them.
    testcases = PIPE_TESTS + (["single_replica_upsets"] if tmr_ctrl else [])
    sim.run("ns_ecc_pipe", "unit.tb_ecc_pipe",
            parameters={"DATA_W": data_w, "ADDR_W": addr_w, "TMR_CTRL": tmr_ctrl},
            tag=f"pipe_w{data_w}_tmr{tmr_ctrl}", testcase=testcases)
