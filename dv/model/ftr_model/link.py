# =============================================================================
# link.py
# Timing-link frames and CRC-32
# =============================================================================

DELIMITER = 0x1ACFFC1D
CRC_POLY = 0x04C11DB7
CRC_INIT = 0xFFFFFFFF
TYPE_SERVER = 0x01
TYPE_CLIENT = 0x02
SERVER_BITS = 240
CLIENT_BITS = 96

# Server fields after the delimiter, in order of transmission
SERVER_FIELDS = (("type", 8), ("status", 8), ("seq", 16), ("t1", 48), ("t4", 48), ("tod", 48))
CLIENT_FIELDS = (("type", 8), ("status", 8), ("seq", 16))


def to_bits(value, width):
    """MSB first."""
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def from_bits(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


def crc32_bits(bits, crc=CRC_INIT):
    """CRC-32, polynomial 0x04C11DB7, no reflection, no final inversion."""
    for bit in bits:
        feedback = ((crc >> 31) & 1) ^ bit
        crc = (crc << 1) & 0xFFFFFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc32_bytes(data):
    bits = []
    for byte in data:
        bits += to_bits(byte, 8)
    return crc32_bits(bits)


def _pack(fields, values):
    body = []
    for name, width in fields:
        body += to_bits(values[name] & ((1 << width) - 1), width)
    return to_bits(DELIMITER, 32) + body + to_bits(crc32_bits(body), 32)


def server_frame(status, seq, t1, t4, tod):
    """Bits of a server frame; t1 and t4 are 32.16 ticks as integers."""
    values = dict(type=TYPE_SERVER, status=status, seq=seq, t1=t1, t4=t4, tod=tod)
    return _pack(SERVER_FIELDS, values)


def client_frame(status, seq):
    return _pack(CLIENT_FIELDS, dict(type=TYPE_CLIENT, status=status, seq=seq))


def parse(bits):
    """Fields of a frame that starts with the delimiter, or None if it is bad."""
    if len(bits) < 72 or from_bits(bits[:32]) != DELIMITER:
        return None
    kind = from_bits(bits[32:40])
    fields = SERVER_FIELDS if kind == TYPE_SERVER else CLIENT_FIELDS if kind == TYPE_CLIENT else None
    if fields is None:
        return None
    width = sum(w for _, w in fields)
    body = bits[32 : 32 + width]
    if len(bits) < 32 + width + 32 or crc32_bits(body) != from_bits(bits[32 + width : 64 + width]):
        return None
    values, position = {}, 0
    for name, w in fields:
        values[name] = from_bits(body[position : position + w])
        position += w
    return values


def idle_fill(count):
    """Alternating bits starting with 0."""
    return [i & 1 for i in range(count)]
