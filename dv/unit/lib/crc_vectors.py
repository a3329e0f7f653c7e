#!/usr/bin/env python3
"""Write CRC test vectors for tb_crc.v, computed without the RTL functions.

CRC-16 comes from binascii.crc_hqx (CRC-16/CCITT, MSB first, no final xor).
CRC-8 comes from a table built here. Both are checked against the check
values of the interface specification first.
"""
import binascii
import random
import sys


def crc8_table():
    table = []
    for value in range(256):
        crc = value
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
        table.append(crc)
    return table


CRC8_TABLE = crc8_table()


def crc8(data, crc=0xFF):
    for byte in data:
        crc = CRC8_TABLE[crc ^ byte]
    return crc


def crc16(data, crc=0xFFFF):
    return binascii.crc_hqx(bytes(data), crc)


def main():
    out_path = sys.argv[1]
    count = int(sys.argv[2]) if len(sys.argv) > 2 else 2000
    assert crc16(b"123456789") == 0x29B1
    assert crc8(b"123456789") == 0xFB

    rng = random.Random(1)
    lines = []
    for index in range(count):
        crc16_in = 0xFFFF if index % 7 == 0 else rng.getrandbits(16)
        word = rng.getrandbits(32)
        crc8_in = 0xFF if index % 5 == 0 else rng.getrandbits(8)
        byte = rng.getrandbits(8)
        word_bytes = word.to_bytes(4, "little")
        crc16_out = crc16(word_bytes, crc16_in)
        crc8_out = crc8([byte], crc8_in)
        scw_out = crc8(word_bytes[1:3])
        lines.append(
            f"{crc16_in:04x}{word:08x}{crc16_out:04x}{crc8_in:02x}{byte:02x}{crc8_out:02x}{scw_out:02x}"
        )
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
