"""Self-tests of syn/budgets.py on hand-made OpenSTA logs."""

import importlib.util
from pathlib import Path

import pytest

SCRIPT = Path(__file__).resolve().parents[2] / "syn" / "budgets.py"
spec = importlib.util.spec_from_file_location("budgets", SCRIPT)
budgets = importlib.util.module_from_spec(spec)
spec.loader.exec_module(budgets)

BLOCKS = ["block_a", "block_b"]

def write(tmp_path, text):
    log = tmp_path / "sta.log"
    log.write_text(text)
    return log


# Paths from an input to an output

THROUGH = """\
worst slack -40.00
@through i_req[3] o_rsp[0] 12.5
@through i_valid o_ready -40.0
@end 2
"""


def test_through_paths(tmp_path):
    assert budgets.through_paths(write(tmp_path, THROUGH)) == [
        ("i_req[3]", "o_rsp[0]", 12.5),
        ("i_valid", "o_ready", -40.0),
    ]


@pytest.mark.parametrize("text, message", [
    ("@through i_a o_b 1.0\n@warning slow\n@end 1\n", "unparsed"),
    ("@through i_a o_b 1.0\n", "cut short"),
    ("@through i_a o_b 1.0\n@end 2\n", "2 paths found, 1 listed"),
    ("@through i_a o_b inf\n@end 1\n", "no slack"),
    ("@through i_a o_b nan\n@end 1\n", "no slack"),
    ("@through i_a o_b 1.0\n@end 1\n@through i_c o_d 2.0\n", "unparsed"),
    pytest.param("@through i_a o_b 12.x\n@end 1\n", "unparsed"),
    pytest.param("@through i_a o_b 12.5\n@end two\n", "unparsed"),
], ids=["unparsed", "cut short", "count", "inf", "nan", "after end", "malformed slack", "malformed count"])
def test_through_paths_rejects(tmp_path, text, message):
    with pytest.raises(budgets.BudgetError, match=message):
        budgets.through_paths(write(tmp_path, text))


# Check of a block synthesized alone

def run_check(monkeypatch, tmp_path, text):
    log = write(tmp_path, text)
    monkeypatch.setattr(budgets, "run_sta", lambda *args, **fields: log)
    return budgets.check("sta", "rl_block", tmp_path, "asap7", "base")


def test_check_fails_on_negative_slack(monkeypatch, tmp_path, capsys):
    assert run_check(monkeypatch, tmp_path, THROUGH) == 1
    printed = capsys.readouterr()
    assert "i_valid -> o_ready: -40.0 ps" in printed.out
    assert "rl_block" in printed.err


def test_check_passes_on_positive_slack(monkeypatch, tmp_path, capsys):
    assert run_check(monkeypatch, tmp_path, "@through i_a o_b 12.5\n@through i_c o_d 0.5\n@end 2\n") == 0
    assert capsys.readouterr().err == ""


def test_check_passes_without_paths(monkeypatch, tmp_path, capsys):
    assert run_check(monkeypatch, tmp_path, "@end 0\n") == 0
    assert "no path from an input to an output" in capsys.readouterr().out


# Seam tables of a unit

UNIT = """\
@block u_a block_a
@block u_b block_b
worst slack 480.00
@output u_a/o_x
@driver u_a/drive/Y 1000.0
@load u_b/sink/A 500.0
@input u_b/i_x
@output u_a/o_tie
@driver u_a/tie/H inf
@load u_b/hold/D inf
@input u_b/i_tie
@end
"""


def test_budgets(tmp_path):
    instances, outputs = budgets.parse(write(tmp_path, UNIT), BLOCKS)
    notes = {key: [] for key in ("constant", "unloaded", "feedthrough", "top", "short")}
    tables, seams = budgets.budgets(instances, outputs, notes)

    time = round((1000.0 + budgets.CROSSING / 2) * budgets.PERIOD / (budgets.PERIOD - 500.0), 1)
    assert seams == [("u_a/o_x", time)]
    assert tables["block_a"]["outputs"] == {"o_x": time}
    assert tables["block_b"]["inputs"] == {"i_x": time}
    assert tables["block_b"]["constants"] == {"i_tie"}
    assert tables["block_a"]["constants"] == set()
    assert notes["constant"] == ["u_a/o_tie"]


@pytest.mark.parametrize("text, message", [
    (UNIT.replace("@end", "@seam u_a/o_x\n@end"), "unparsed"),
    (UNIT.replace("@end\n", ""), "cut short"),
    (UNIT.replace("@block u_b block_b\n", ""), "block_b"),
    pytest.param(UNIT.replace("Y 1000.0", "Y 1000.x"), "unparsed"),
], ids=["unparsed", "cut short", "missing block", "malformed arrival"])
def test_parse_rejects(tmp_path, text, message):
    with pytest.raises(budgets.BudgetError, match=message):
        budgets.parse(write(tmp_path, text), BLOCKS)
