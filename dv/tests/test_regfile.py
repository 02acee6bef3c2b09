"""Register file and APB slave unit tests."""

import pytest

from dv import sim


@pytest.mark.parametrize("infield", [0, 1], ids=["tester", "infield"])
def test_regfile(infield):
    name = "access_regfile" if infield == 0 else "access_regfile_infield"
    binary = sim.build(name, "tb_regfile", sim.file_list("dv/unit/regfile/files.f"),
                       extra=[f"-GINFIELD={infield}"])
    sim.run(binary)


def test_apb_slave():
    binary = sim.build("access_apb", "tb_apb", sim.file_list("dv/unit/regfile/apb.f"))
    sim.run(binary)
