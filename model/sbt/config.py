import json
from typing import NamedTuple

VA_CODES = {39: 0, 48: 1, 57: 2, 64: 3}
JTC_CODES = {0: 0, 4: 1, 8: 2, 16: 3}
FIELDS = ("va", "bmap", "jtc", "ras", "sync_per", "priv", "data_mode", "data_table")
REQUIRED = FIELDS[:5]

# DATA TRACE
DATA_OFF = 0
DATA_LOADS = 1
DATA_STORES = 2
DATA_BOTH = 3
DATA_TABLE_CODES = {0: 0, 4: 1, 8: 2, 16: 3}
CODE_DATA_BIT = 15

# COMPARATORS
ADDRESS_COMPARATORS = 4
CONTEXT_COMPARATORS = 2
PAIRS = 2
ACTION_OFF = 0
ACTION_START = 1
ACTION_STOP = 2
ACTION_TRIGGER = 3
ACTIONS = {"off": ACTION_OFF, "start": ACTION_START, "stop": ACTION_STOP,
           "trigger": ACTION_TRIGGER}
RANGE_SINGLE = 0
RANGE_ENTRY = 1
RANGE_INCLUDE = 2
RANGE_EXCLUDE = 3
RANGES = {"single": RANGE_SINGLE, "range": RANGE_ENTRY, "include": RANGE_INCLUDE,
          "exclude": RANGE_EXCLUDE}
COMPARATOR_FIELDS = {"cmp_addr": (ADDRESS_COMPARATORS, 64, None),
                     "cmp_action": (ADDRESS_COMPARATORS, 2, ACTIONS),
                     "ctx_value": (CONTEXT_COMPARATORS, 32, None),
                     "ctx_mask": (CONTEXT_COMPARATORS, 32, None),
                     "ctx_action": (CONTEXT_COMPARATORS, 2, ACTIONS),
                     "range_mode": (PAIRS, 2, RANGES)}

# CMP_CTRL LAYOUT
CTRL_ACTION_BITS = 2
CTRL_CONTEXT_LSB = 8
CTRL_RANGE_LSB = 12


class ConfigError(Exception):
    pass


class Config(NamedTuple):
    va: int = 64
    bmap: int = 32
    jtc: int = 0
    ras: int = 0
    sync_per: int = 4096
    priv: int = 0xF
    cmp_addr: tuple = (0,) * ADDRESS_COMPARATORS
    cmp_action: tuple = (ACTION_OFF,) * ADDRESS_COMPARATORS
    ctx_value: tuple = (0,) * CONTEXT_COMPARATORS
    ctx_mask: tuple = (0,) * CONTEXT_COMPARATORS
    ctx_action: tuple = (ACTION_OFF,) * CONTEXT_COMPARATORS
    range_mode: tuple = (RANGE_SINGLE,) * PAIRS
    data_mode: int = DATA_OFF
    data_table: int = 0

    @property
    def address_bytes(self):
        return (self.va + 7) // 8

    @property
    def code(self):
        """The 16-bit config field of SYNC and TRAP."""
        return (VA_CODES[self.va] | (self.bmap - 1) << 2 | JTC_CODES[self.jtc] << 7
                | self.ras << 9 | (self.data_mode != DATA_OFF) << CODE_DATA_BIT)

    @property
    def data_code(self):
        """The data config byte that follows the config field, or None with data trace off."""
        if self.data_mode == DATA_OFF:
            return None
        return self.data_mode | DATA_TABLE_CODES[self.data_table] << 2

    def traces(self, store):
        """Whether the data mode selects a load (store 0) or a store (store 1)."""
        return bool(self.data_mode >> store & 1)

    @property
    def cmp_ctrl(self):
        """The CMP_CTRL register word."""
        word = 0
        for index, action in enumerate(self.cmp_action):
            word |= action << CTRL_ACTION_BITS * index
        for index, action in enumerate(self.ctx_action):
            word |= action << CTRL_CONTEXT_LSB + CTRL_ACTION_BITS * index
        for pair, mode in enumerate(self.range_mode):
            word |= mode << CTRL_RANGE_LSB + CTRL_ACTION_BITS * pair
        return word


def from_cmp_ctrl(config, word):
    """config with the actions and range modes of a CMP_CTRL word."""
    def field(lsb):
        return (word >> lsb) & ((1 << CTRL_ACTION_BITS) - 1)
    return config._replace(
        cmp_action=tuple(field(CTRL_ACTION_BITS * index)
                         for index in range(ADDRESS_COMPARATORS)),
        ctx_action=tuple(field(CTRL_CONTEXT_LSB + CTRL_ACTION_BITS * index)
                         for index in range(CONTEXT_COMPARATORS)),
        range_mode=tuple(field(CTRL_RANGE_LSB + CTRL_ACTION_BITS * pair)
                         for pair in range(PAIRS)))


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
    if config.data_mode not in (DATA_OFF, DATA_LOADS, DATA_STORES, DATA_BOTH):
        raise ConfigError(f"data_mode {config.data_mode} is not 0 to 3")
    if config.data_table not in DATA_TABLE_CODES:
        raise ConfigError(f"data_table {config.data_table} is not 0, 4, 8 or 16")

    for name, (count, width, _) in COMPARATOR_FIELDS.items():
        values = getattr(config, name)
        if len(values) != count:
            raise ConfigError(f"{name} holds {len(values)} values, not {count}")
        for value in values:
            if not 0 <= value < 1 << width:
                raise ConfigError(f"{name} value {value:#x} does not fit {width} bits")
    # The high comparator of a range has no action of its own.
    for pair, mode in enumerate(config.range_mode):
        high = 2 * pair + 1
        if mode != RANGE_SINGLE and config.cmp_action[high] != ACTION_OFF:
            raise ConfigError(f"address comparator {high} has an action while pair {pair} "
                              "is a range")
    return config


def from_code(code, data_code=None):
    """Config of a SYNC or TRAP config field and its data config byte.

    The filter and period are not in it.
    """
    va = {value: key for key, value in VA_CODES.items()}[code & 3]
    jtc = {value: key for key, value in JTC_CODES.items()}[(code >> 7) & 3]
    data_mode = DATA_OFF
    data_table = 0
    if data_code is not None:
        data_mode = data_code & 3
        data_table = {value: key for key, value in DATA_TABLE_CODES.items()}[(data_code >> 2) & 3]
    return Config(va=va, bmap=((code >> 2) & 31) + 1, jtc=jtc, ras=(code >> 9) & 63,
                  data_mode=data_mode, data_table=data_table)


def has_data_code(code):
    return bool(code >> CODE_DATA_BIT & 1)


def _comparator_values(name, values, where):
    count, _, names = COMPARATOR_FIELDS[name]
    if not isinstance(values, list) or len(values) != count:
        raise ConfigError(f"{where}: {name} must be a list of {count} values")
    result = []
    for value in values:
        if isinstance(value, str) and names is not None and value in names:
            result.append(names[value])
        elif isinstance(value, str):
            try:
                result.append(int(value, 0))
            except ValueError:
                raise ConfigError(f"{where}: {name} value {value!r} is not known") from None
        elif isinstance(value, int) and not isinstance(value, bool):
            result.append(value)
        else:
            raise ConfigError(f"{where}: {name} value {value!r} is not a number")
    return tuple(result)


def load(path):
    with open(path) as handle:
        try:
            fields = json.load(handle)
        except json.JSONDecodeError as error:
            raise ConfigError(f"{path}: {error}") from None
    unknown = set(fields) - set(FIELDS) - set(COMPARATOR_FIELDS)
    if unknown:
        raise ConfigError(f"{path}: unknown fields {sorted(unknown)}")
    missing = [name for name in REQUIRED if name not in fields]
    if missing:
        raise ConfigError(f"{path}: missing fields {missing}")
    for name in COMPARATOR_FIELDS:
        if name in fields:
            fields[name] = _comparator_values(name, fields[name], path)
    try:
        return check(Config(**fields))
    except ConfigError as error:
        raise ConfigError(f"{path}: {error}") from None
