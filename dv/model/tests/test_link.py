# =============================================================================
# test_link.py
# CRC-32 and timing-link frame packing
# =============================================================================

from ftr_model import link


def test_crc_check_value():
    assert link.crc32_bytes(b"123456789") == 0x0376E6E7


def test_frame_lengths():
    assert len(link.server_frame(1, 7, 1 << 40, 5, 123)) == link.SERVER_BITS
    assert len(link.client_frame(1, 0xFFFF)) == link.CLIENT_BITS


def test_server_frame_fields():
    bits = link.server_frame(status=3, seq=0x1234, t1=0xABCDEF012345, t4=0x000100008000, tod=86400)
    assert link.from_bits(bits[:32]) == 0x1ACFFC1D
    assert link.from_bits(bits[32:40]) == 0x01
    assert link.from_bits(bits[48:64]) == 0x1234
    assert link.from_bits(bits[64:112]) == 0xABCDEF012345
    fields = dict(type=1, status=3, seq=0x1234, t1=0xABCDEF012345, t4=0x000100008000, tod=86400)
    assert link.parse(bits) == fields


def test_crc_covers_type_to_last_field():
    bits = link.client_frame(status=1, seq=42)
    body = bits[32:64]
    assert link.crc32_bits(body) == link.from_bits(bits[64:96])

    # No final inversion, so the CRC over body and CRC is zero
    assert link.crc32_bits(body + bits[64:96]) == 0


def test_corrupt_frame_is_dropped():
    bits = link.server_frame(1, 2, 3, 4, 5)
    for position in (33, 100, 239):
        broken = list(bits)
        broken[position] ^= 1
        assert link.parse(broken) is None


def test_idle_fill_starts_with_zero():
    assert link.idle_fill(5) == [0, 1, 0, 1, 0]
