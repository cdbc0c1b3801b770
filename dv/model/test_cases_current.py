# Committed case files match their generator

import pathlib

import gen_cases


def test_cases_are_current():
    generated = gen_cases.generate_all()
    committed = {path.name: path.read_text() for path in gen_cases.CASE_DIR.glob("*.hex")}
    assert sorted(committed) == sorted(generated)
    stale = [name for name, text in generated.items() if committed[name] != text]
    assert stale == [], f"regenerate with dv/model/gen_cases.py: {stale}"
