"""isqrt's parameter rules (the specification's Parameters section): each illegal set stops
elaboration with the message of the rule it breaks, and the legal sets at the edges of every
rule elaborate. Verilator elaborates the design files in lint mode, where an elaboration-time
$fatal stops the run with its message."""

import subprocess

import pytest

import sim

# Each illegal set with the rule its message must name.
ILLEGAL = {
    "radicand_w_odd": ({"RADICAND_W": 15}, "RADICAND_W must be even, 2 to 64"),
    "radicand_w_zero": ({"RADICAND_W": 0}, "RADICAND_W must be even, 2 to 64"),
    "radicand_w_66": ({"RADICAND_W": 66}, "RADICAND_W must be even, 2 to 64"),
    "frac_bits_17": ({"FRAC_BITS": 17}, "FRAC_BITS must be 0 to 16"),
    "bits_per_cycle_3": ({"BITS_PER_CYCLE": 3}, "BITS_PER_CYCLE must be 1, 2 or 4"),
    "bits_per_cycle_8": ({"BITS_PER_CYCLE": 8}, "BITS_PER_CYCLE must be 1, 2 or 4"),
    # ROOT_W 9 (odd) allows only 1; ROOT_W 10 (2 modulo 4) allows 1 and 2.
    "bits_per_cycle_2_root_9": ({"RADICAND_W": 18, "BITS_PER_CYCLE": 2},
                                "BITS_PER_CYCLE must be 1, 2 or 4 and divide ROOT_W"),
    "bits_per_cycle_4_root_10": ({"RADICAND_W": 20, "BITS_PER_CYCLE": 4},
                                 "BITS_PER_CYCLE must be 1, 2 or 4 and divide ROOT_W"),
    "tag_w_zero": ({"TAG_W": 0}, "TAG_W must be 1 to 64"),
    "tag_w_65": ({"TAG_W": 65}, "TAG_W must be 1 to 64"),
}
# The edges of every rule, each legal.
LEGAL = {
    "radicand_w_2": {"RADICAND_W": 2, "BITS_PER_CYCLE": 1},
    "radicand_w_64_frac_16": {"RADICAND_W": 64, "FRAC_BITS": 16, "BITS_PER_CYCLE": 4},
    "bits_per_cycle_1_root_9": {"RADICAND_W": 18, "BITS_PER_CYCLE": 1},
    "bits_per_cycle_2_root_10": {"RADICAND_W": 20, "BITS_PER_CYCLE": 2},
    "tag_w_1": {"TAG_W": 1},
    "tag_w_64": {"TAG_W": 64},
}


def elaborate(parameters):
    """Verilator's lint run over the design files (from the copy under test, if any) with the
    parameters: its return code and output."""
    command = ["verilator", "--lint-only", "--top-module", "isqrt"]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    command += [str(path) for path in sim.file_list("isqrt/isqrt.f")]
    done = subprocess.run(command, capture_output=True, text=True, timeout=120, check=False)
    return done.returncode, done.stdout + done.stderr


@pytest.mark.parametrize("name", ILLEGAL)
def test_illegal_parameters_rejected(name):
    parameters, rule = ILLEGAL[name]
    code, output = elaborate(parameters)
    assert code != 0, f"{parameters} elaborated; the rule '{rule}' should have stopped it"
    assert rule in output, f"{parameters} stopped without naming the rule '{rule}':\n{output}"


@pytest.mark.parametrize("name", LEGAL)
def test_legal_edges_elaborate(name):
    code, output = elaborate(LEGAL[name])
    assert code == 0, f"{LEGAL[name]} is legal but did not elaborate:\n{output}"
