"""Package constant cross-check"""

import os
import re

from conftest import REPOSITORY
from hnlmodel import constants as model

PACKAGE = os.path.join(REPOSITORY, "rtl", "hnl_pkg.sv")


def package_values():
    with open(PACKAGE) as source:
        text = source.read()
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(\w+)\s*;", text):
        values[name] = int(value) if value.isdigit() else values[value]
    for name, base, value in re.findall(r"(\w+)\s*=\s*\d+'([dbh])([0-9a-fA-F_]+)", text):
        values[name] = int(value.replace("_", ""), {"d": 10, "b": 2, "h": 16}[base])
    return values


def test_model_constants_match_package():
    values = package_values()
    names = [name for name in dir(model) if name.isupper() and isinstance(getattr(model, name), int)]
    names += list(model.COMMIT_ERRORS)
    checked = 0
    for name in names:
        expected = model.COMMIT_ERRORS.get(name, getattr(model, name, None))
        assert name in values, f"{name} missing from the package"
        assert values[name] == expected, f"{name}: package {values[name]}, model {expected}"
        checked += 1
    print(f"{checked} constants agree with the package")
