"""Register programming of a scenario's configuration, by register name from the specification."""

from . import order, regs, scenario


class Programmer:
    def __init__(self, case):
        self.case = case
        self.registers = regs.load()
        self.missing = []

    def address(self, name, index=0, window=None):
        key = name if window is None else f"{name}@{window:X}"
        register = self.registers.get(key) or self.registers.get(name)
        if register is None:
            raise KeyError(f"register {name} is not in the specification")
        return register.address(index)

    def write(self, name, value, index=0, window=None, cycle=0):
        address = self.address(name, index, window)
        if address is not None:
            self.case.write(address, value & 0xFFFFFFFF, cycle=cycle)

    def read(self, name, value, mask=0xFFFFFFFF, index=0, window=None, cycle=0):
        address = self.address(name, index, window)
        if address is not None:
            self.case.read(address, value, mask, cycle=cycle)

    def poll(self, name, value, mask=0xFFFFFFFF, index=0, limit=1000):
        address = self.address(name, index)
        if address is not None:
            self.case.poll(address, value, mask, limit)


def program_arb(prog, config):
    for channel, cfg in enumerate(config["channels"]):
        prog.write("CHAN_CTRL", int(cfg.get("verify", False)), index=channel)
        prog.write("CHAN_GAP_WINDOW", cfg.get("gap_window", 0x700), index=channel)
        prog.write("CHAN_SILENCE_WINDOW", cfg.get("silence_window", 0), index=channel)
        prog.write("CHAN_EXPECTED", cfg.get("expected", 0), index=channel)
        prog.read("CHAN_EXPECTED", cfg.get("expected", 0), index=channel)


def slot_word(config, instrument):
    """One byte per lane: valid, row, leg of the pairs that use the instrument."""
    word = 0
    for pair, cfg in config["pairs"].items():
        pair = int(pair)
        lane = pair % 4
        row = pair // 4
        for leg, key in ((0, "leg_a"), (1, "leg_b")):
            if cfg[key] == instrument:
                word |= (0x80 | (row << 1) | leg) << (8 * lane)
    return word


INST_COMMIT_ALL = 0x7F << 16


def program_book(prog, config):
    for instrument, cfg in sorted(config["instruments"].items(), key=lambda i: int(i[0])):
        instrument = int(instrument)
        limits = cfg["limits"]
        prog.write("INST_CHANNEL", cfg["channel"] | (cfg["session"] << 4))
        prog.write("INST_SLOTS", slot_word(config, instrument))
        prog.write("INST_BAND_LOW", cfg["band_low"])
        prog.write("INST_BAND_HIGH", cfg["band_high"])
        prog.write("INST_MAX_QTY", limits["max_qty"])
        prog.write("INST_MAX_POSITION", limits["max_position"])
        prog.write("INST_MAX_NOTIONAL_LO", limits["max_notional"])
        prog.write("INST_MAX_NOTIONAL_HI", limits["max_notional"] >> 32)
        prog.write("INST_COLLAR_LO", limits["collar"])
        prog.write("INST_COLLAR_HI", limits["collar"] >> 32)
        prog.write("INST_COMMIT", INST_COMMIT_ALL | instrument)
        prog.write("BOOK_CLEAR", instrument)


def program_risk(prog, config):
    risk = config.get("risk", {})
    prog.write("GLOBAL_DEPTH", risk.get("global_depth", 0xFFFF))
    prog.write("GLOBAL_PERIOD", risk.get("global_period", 1))
    prog.write("PAIR_TICK", risk.get("pair_tick", 1))
    rows = risk.get("pair_rows", {})
    for pair in sorted(int(p) for p in config["pairs"]):
        period, depth = rows.get(str(pair), rows.get(pair, (1, 0xFF)))
        prog.write("PAIR_TABLE", (period & 0xFFFF) | (depth & 0xFF) << 16, index=pair)
    prog.write("HEARTBEAT_WINDOW", risk.get("heartbeat_window", 0))
    prog.write("CONTROL", risk.get("control", 0))


def staged_words(data):
    """Staging words hold bytes little-endian: byte 4i in bits [7:0] of word i."""
    data = bytes(data) + bytes(-len(data) % 4)
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def program_order(prog, config):
    for session, cfg in sorted(config["sessions"].items(), key=lambda s: int(s[0])):
        session = int(session)
        header = order.session_header(cfg)
        for index, word in enumerate(staged_words(header)):
            prog.write("HEADER_STAGE", word, index=index)
        patch = cfg["patch"]
        prog.write("PATCH_SIDE", patch["side_offset"] | (patch["buy_code"] << 8)
                   | (patch["sell_code"] << 16))
        prog.write("PATCH_FIELDS", patch["price_offset"] | (patch["size_offset"] << 8)
                   | (patch["id_offset"] << 16) | (int(patch.get("little_endian", False)) << 24))
        prog.write("HEADER_COMMIT", session)
        prog.poll("SESSION_STATUS", 0x4, mask=0x6, index=session)
        prog.write("SND_NXT", cfg["snd_nxt"], index=session)
        prog.write("IP_ID", cfg["ip_id"], index=session)
    for instrument, body in sorted(config["bodies"].items(), key=lambda b: int(b[0])):
        for index, word in enumerate(staged_words(bytes.fromhex(body))):
            prog.write("BODY_STAGE", word, index=index)
        prog.write("BODY_COMMIT", int(instrument))
    prog.write("ORDER_ID", config.get("order_id", 0))


def program_rx(prog, config):
    for window in (0x1, 0x2):
        for entry, cfg in enumerate(config["channels"]):
            address = int.from_bytes(bytes(int(b) for b in cfg["ip_dst"].split(".")), "big")
            prog.write("CHAN_STAGE_ADDR", address, window=window)
            prog.write("CHAN_STAGE_PORT", cfg["udp_dport"] | (1 << 16), window=window)
            prog.write("CHAN_COMMIT", entry, window=window)
            prog.read("CHAN_PORT", cfg["udp_dport"] | (1 << 16), index=entry, window=window)
        prog.write("MAX_FRAME_LEN", config.get("max_frame", 1522), window=window)


def descriptor(field):
    if field is None:
        return 0
    offset, width, big_endian = field
    return offset | (width << 8) | (int(big_endian) << 12)


def program_extract(prog, config):
    extract = config["extract"]
    offset, width, big_endian = extract["seq"]
    prog.write("HEADER_LEN", extract["header_len"])
    prog.write("SEQ_FIELD", offset | (width << 8) | (int(big_endian) << 12))
    len_offset, len_width, len_big = extract["length"]
    type_offset = extract["type"][0]
    prog.write("MSG_FIELDS", len_offset | (int(len_width == 2) << 8) | (int(len_big) << 9)
               | (type_offset << 16))
    for number, tmpl in enumerate(extract["templates"]):
        two_sided = "bid_price" in tmpl
        word0 = tmpl["type"] | (tmpl.get("bid_code", 0) << 8) | (tmpl.get("ask_code", 1) << 16) \
            | (int(two_sided) << 30) | (1 << 31)
        if two_sided:
            words = [word0, descriptor(tmpl["instrument"]),
                     descriptor(tmpl["bid_price"]) | (descriptor(tmpl["bid_size"]) << 16),
                     descriptor(tmpl["ask_price"]) | (descriptor(tmpl["ask_size"]) << 16)]
        else:
            words = [word0, descriptor(tmpl["instrument"]) | (descriptor(tmpl["side"]) << 16),
                     descriptor(tmpl["price"]) | (descriptor(tmpl["size"]) << 16), 0]
        for index, word in enumerate(words):
            prog.write(f"TPL_STAGE{index}", word)
        prog.write("TPL_COMMIT", number)
        for index, word in enumerate(words):
            prog.read(f"TPL_WORD{index}", word, index=number)


def lane_words(params):
    mask32 = 0xFFFFFFFF
    return [
        ("STAGE_BETA", params["beta"] & mask32),
        ("STAGE_MU_LOW", params["mu"] & mask32),
        ("STAGE_MU_HIGH", (params["mu"] >> 32) & 0xFFFF),
        ("STAGE_RECIP", params["recip"]),
        ("STAGE_ENTRY", params["entry"]),
        ("STAGE_EXIT", params["exit"]),
        ("STAGE_HYSTERESIS", params.get("hysteresis", 0)),
        ("STAGE_QTY_A", params["qty_a"]),
        ("STAGE_QTY_B", params["qty_b"]),
        ("STAGE_AGGRESSION", params["aggression"]),
        ("STAGE_COOLDOWN", params["cooldown"]),
        ("STAGE_TIMEOUT", params["pending_timeout"]),
        ("STAGE_CONFIG", params["mode"] | (params["price_sel_a"] << 4)
         | (params["price_sel_b"] << 8)),
    ]


PAIR_COMMIT = 1 << 0
PAIR_SWAP_REQUEST = 1 << 1


def stage_pair(prog, pair, params, cycle=0):
    for name, value in lane_words(params):
        prog.write(name, value, cycle=cycle)
        cycle = 0
    prog.write("PAIR_CONTROL", PAIR_COMMIT | PAIR_SWAP_REQUEST, index=pair)


def program_lane(prog, config):
    for pair, params in sorted(config["pairs"].items(), key=lambda p: int(p[0])):
        stage_pair(prog, int(pair), params)
    prog.write("SWAP", 1)
    for pair, params in sorted(config["pairs"].items(), key=lambda p: int(p[0])):
        prog.read("PAIR_CONFIG", lane_words(params)[-1][1], index=int(pair))


UNITS = [program_rx, program_arb, program_extract, program_book, program_lane, program_risk,
         program_order]


def program(case, start=None):
    """Append the register script that loads the case's configuration before traffic."""
    prog = Programmer(case)
    first = scenario.first_ready_cycle(scenario.FIRST_RELEASE) if start is None else start
    prog.read("CTRL_ID", 0x54425432, cycle=first)
    prog.read("CTRL_VERSION", 0x00010000)
    prog.write("CTRL_SCRATCH", 0xA5A5_5A5A)
    prog.read("CTRL_SCRATCH", 0xA5A5_5A5A)
    for unit in UNITS:
        unit(prog, case.config)
    if prog.missing:
        raise KeyError(f"registers not in the specification: {sorted(set(prog.missing))}")
    return prog
