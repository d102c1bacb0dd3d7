"""Message extractor: messages and their fields from a datagram payload."""

from dataclasses import dataclass

from . import feed

MSG_MIN_BYTES = 16
NUM_INSTRUMENTS = 1024
# A template whose deciding price ends before this message offset does not qualify for 26 cycles
QUALIFY_PRICE_END = 15


@dataclass
class Message:
    index: int
    offset: int
    template: int
    two_sided: bool
    instrument: int
    side: int = 0
    price: int = 0
    size: int = 0
    bid_price: int = 0
    ask_price: int = 0
    bid_size: int = 0
    ask_size: int = 0
    price_end: int = 0
    size_end: int = 0
    qualifies: bool = True
    size_ends: tuple = ()


def _field(spec):
    if spec is None:
        return None
    return feed.Field(spec[0], spec[1], spec[2])


def templates_from_config(config):
    """Template descriptors by message type."""
    templates = {}
    for index, tmpl in enumerate(config["templates"]):
        templates[tmpl["type"]] = (index, {k: _field(v) if isinstance(v, list) else v
                                           for k, v in tmpl.items()})
    return templates


def extract(payload, config):
    """Returns (messages, events); events are (code, message offset)."""
    header = config["header_len"]
    length_field = _field(config["length"])
    type_field = _field(config["type"])
    templates = templates_from_config(config)
    messages = []
    events = []
    offset = header
    index = 0
    while offset < len(payload):
        if offset + length_field.end >= len(payload):
            events.append(("MSG_OVERRUN", offset))
            break
        length = length_field.unpack(payload, offset)
        if length < MSG_MIN_BYTES:
            events.append(("MSG_SHORT", offset))
            break
        if offset + length > len(payload):
            events.append(("MSG_OVERRUN", offset))
            break
        msg_type = type_field.unpack(payload, offset)
        if msg_type in templates:
            number, tmpl = templates[msg_type]
            two_sided = tmpl.get("bid_price") is not None
            instrument = tmpl["instrument"].unpack(payload, offset) & 0xFFFFFFFF
            if instrument >= NUM_INSTRUMENTS:
                events.append(("BAD_INSTRUMENT", offset))
                index += 1
                offset += length
                continue
            message = Message(index=index, offset=offset, template=number, two_sided=two_sided,
                              instrument=instrument & 0x3FF)
            if two_sided:
                message.bid_price = tmpl["bid_price"].unpack(payload, offset)
                message.ask_price = tmpl["ask_price"].unpack(payload, offset)
                message.bid_size = tmpl["bid_size"].unpack(payload, offset)
                message.ask_size = tmpl["ask_size"].unpack(payload, offset)
                message.price_end = offset + max(tmpl["bid_price"].end, tmpl["ask_price"].end)
                message.size_end = offset + max(tmpl["bid_size"].end, tmpl["ask_size"].end)
                message.size_ends = ((0, offset + tmpl["bid_size"].end),
                                     (1, offset + tmpl["ask_size"].end))
            else:
                side = tmpl["side"].unpack(payload, offset)
                if side not in (tmpl.get("bid_code", 0), tmpl.get("ask_code", 1)):
                    events.append(("BAD_SIDE", offset))
                    index += 1
                    offset += length
                    continue
                message.side = 0 if side == tmpl.get("bid_code", 0) else 1
                message.price = tmpl["price"].unpack(payload, offset)
                message.size = tmpl["size"].unpack(payload, offset)
                message.price_end = offset + tmpl["price"].end
                message.size_end = offset + tmpl["size"].end
                message.size_ends = ((message.side, message.size_end),)
            fields = [type_field, tmpl["instrument"]] + ([] if two_sided else [tmpl["side"]])
            price_end = message.price_end - offset
            message.qualifies = price_end >= QUALIFY_PRICE_END and all(
                f.end <= price_end for f in fields)
            messages.append(message)
        else:
            events.append(("UNKNOWN_TYPE", offset))
        index += 1
        offset += length
    return messages, events


def default_config():
    """Extractor settings for the datagrams that feed.py builds."""
    def desc(f):
        return [f.offset, f.width, f.big_endian]

    one = feed.ONE_SIDED
    two = feed.TWO_SIDED
    short = feed.SHORT_PRICE
    return {
        "header_len": feed.HEADER_BYTES,
        "seq": [feed.SEQ_OFFSET, feed.SEQ_WIDTH, True],
        "length": desc(feed.LENGTH_FIELD),
        "type": desc(feed.TYPE_FIELD),
        "templates": [
            {"type": one.msg_type, "bid_code": 0, "ask_code": 1,
             "instrument": desc(one.instrument), "side": desc(one.side),
             "price": desc(one.price), "size": desc(one.size)},
            {"type": two.msg_type, "instrument": desc(two.instrument),
             "bid_price": desc(two.bid_price), "ask_price": desc(two.ask_price),
             "bid_size": desc(two.bid_size), "ask_size": desc(two.ask_size)},
            {"type": short.msg_type, "bid_code": 0, "ask_code": 1,
             "instrument": desc(short.instrument), "side": desc(short.side),
             "price": desc(short.price), "size": desc(short.size)},
        ],
    }
