import json
from typing import NamedTuple

VA_CODES = {39: 0, 48: 1, 57: 2, 64: 3}
JTC_CODES = {0: 0, 4: 1, 8: 2, 16: 3}
FIELDS = ("va", "bmap", "jtc", "ras", "sync_per", "priv")


class ConfigError(Exception):
    pass


class Config(NamedTuple):
    va: int = 64
    bmap: int = 32
    jtc: int = 0
    ras: int = 0
    sync_per: int = 4096
    priv: int = 0xF

    @property
    def address_bytes(self):
        return (self.va + 7) // 8

    @property
    def code(self):
        """The 16-bit config field of SYNC and TRAP."""
        return (VA_CODES[self.va] | (self.bmap - 1) << 2 | JTC_CODES[self.jtc] << 7
                | self.ras << 9)


def check(config):
    if config.va not in VA_CODES:
        raise ConfigError(f"va {config.va} is not 39, 48, 57 or 64")
    if not 1 <= config.bmap <= 32:
        raise ConfigError(f"bmap {config.bmap} is not 1 to 32")
    if config.jtc not in JTC_CODES:
        raise ConfigError(f"jtc {config.jtc} is not 0, 4, 8 or 16")
    if not 0 <= config.ras <= 32:
        raise ConfigError(f"ras {config.ras} is not 0 to 32")
    if not 16 <= config.sync_per <= 65536:
        raise ConfigError(f"sync_per {config.sync_per} is not 16 to 65536")
    if not 0 <= config.priv <= 0xF:
        raise ConfigError(f"priv {config.priv} is not a 4-bit mask")
    return config


def from_code(code):
    """Config of a SYNC or TRAP config field. The filter and period are not in it."""
    va = {value: key for key, value in VA_CODES.items()}[code & 3]
    jtc = {value: key for key, value in JTC_CODES.items()}[(code >> 7) & 3]
    return Config(va=va, bmap=((code >> 2) & 31) + 1, jtc=jtc, ras=(code >> 9) & 63)


def load(path):
    with open(path) as handle:
        try:
            fields = json.load(handle)
        except json.JSONDecodeError as error:
            raise ConfigError(f"{path}: {error}") from None
    unknown = set(fields) - set(FIELDS)
    if unknown:
        raise ConfigError(f"{path}: unknown fields {sorted(unknown)}")
    missing = [name for name in FIELDS[:5] if name not in fields]
    if missing:
        raise ConfigError(f"{path}: missing fields {missing}")
    return check(Config(**fields))
