"""Parameters of a unit testbench build, read from ATL_UNIT_CONFIG."""

import os


def unit_config(required, defaults=None):
    config = {}
    for item in os.environ.get("ATL_UNIT_CONFIG", "").split():
        name, value = item.split("=")
        config[name] = int(value, 0)
    for name in required:
        assert name in config, f"ATL_UNIT_CONFIG does not give {name}"
    for name, value in (defaults or {}).items():
        config.setdefault(name, value)
    return config
