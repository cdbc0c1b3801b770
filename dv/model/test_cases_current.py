# Committed case files match their generators

import importlib.util
import pathlib
import shutil
import sys

import gen_cases

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNIT_GENERATORS = [ROOT / "dv" / "boot" / "gen_boot_cases.py",
                   ROOT / "dv" / "lzprog" / "gen_lz_cases.py"]


def load_generator(path):
    spec = importlib.util.spec_from_file_location(path.stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def unit_cases():
    """Run each unit generator into a scratch folder of the build tree and return its files."""
    generated = {}
    for path in UNIT_GENERATORS:
        module = load_generator(path)
        folder = ROOT / "build" / "case_check" / path.stem
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        module.CASES = folder
        saved = sys.argv
        sys.argv = [str(path)]
        try:
            module.main()
        finally:
            sys.argv = saved
        generated.update({case.name: case.read_text() for case in folder.glob("*.hex")})
    return generated


def test_cases_are_current():
    generated = gen_cases.generate_all()
    generated.update(unit_cases())
    committed = {path.name: path.read_text() for path in gen_cases.CASE_DIR.glob("*.hex")}
    assert sorted(committed) == sorted(generated)
    stale = [name for name, text in generated.items() if committed[name] != text]
    assert stale == [], f"regenerate with the generator named in each file: {stale}"
