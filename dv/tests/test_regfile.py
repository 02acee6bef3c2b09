"""Register file and APB slave unit tests."""

import pytest

from dv import sim


def regfile_binary(infield):
    name = "access_regfile" if infield == 0 else "access_regfile_infield"
    return sim.build(name, "tb_regfile", sim.file_list("dv/unit/regfile/files.f"),
                     extra=[f"-GINFIELD={infield}"])


@pytest.mark.parametrize("infield", [0, 1], ids=["tester", "infield"])
def test_regfile(infield):
    sim.run(regfile_binary(infield))


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("infield", [0, 1], ids=["tester", "infield"])
def test_regfile_fail_log_empty(infield, seed):
    """FAIL_LOG0 and FAIL_LOG1 of an empty failure log, from random storage after reset and
    after every entry is popped, read zero."""
    sim.run(regfile_binary(infield), args=["+fail_log"], seed=seed)


def test_apb_slave():
    binary = sim.build("access_apb", "tb_apb", sim.file_list("dv/unit/regfile/apb.f"))
    sim.run(binary)
