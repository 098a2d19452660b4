#!/usr/bin/env python3
"""Cross-check the C model's sample vectors with the Python cryptography package."""

import argparse
import sys
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

DEFAULT_VECTORS = Path(__file__).resolve().parents[1] / "tests" / "cases" / "crypto_vectors.txt"


def ecb_encrypt(key, data):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(data) + encryptor.finalize()


def xts_encrypt(key1, key2, line, plain):
    tweak = line.to_bytes(16, "little")
    encryptor = Cipher(algorithms.AES(key1 + key2), modes.XTS(tweak)).encryptor()
    return encryptor.update(plain) + encryptor.finalize()


def check_xts(fields):
    line = int.from_bytes(fields["line"], "big")
    return xts_encrypt(fields["key1"], fields["key2"], line, fields["plain"]) == fields["cipher"]


def check_activate(fields):
    if "epoch" in fields:
        blocks = b"".join(bytes([0x01, j, 0, 0]) + fields["epoch"] for j in range(2))
    else:
        blocks = b"".join(bytes([0x02, j]) + bytes(14) for j in range(2))
    return ecb_encrypt(fields["master"], blocks) == fields["working"]


def check_kdf(fields):
    header = fields["domain_object_epoch"]
    count = len(fields["out"]) // 16
    blocks = b"".join(header[:1] + bytes([j]) + header[1:] for j in range(count))
    return ecb_encrypt(fields["working"], blocks) == fields["out"]


def check_ctr(fields):
    key, iv = fields["key"], fields["iv"]

    # GCM encryption of the line gives the same ciphertext as the keystream from IV || 2
    cipher = AESGCM(key).encrypt(iv, fields["plain"], None)[:64]
    keystream = ecb_encrypt(key, b"".join(iv + (j + 2).to_bytes(4, "big") for j in range(4)))
    xored = bytes(p ^ k for p, k in zip(fields["plain"], keystream))
    tag = AESGCM(key).encrypt(iv, b"", cipher)[:8]
    return cipher == fields["cipher"] and xored == fields["cipher"] and tag == fields["tag"]


def check_meta(fields):
    tag = AESGCM(fields["key"]).encrypt(fields["iv"], b"", fields["block"])[:7]
    if tag == bytes(7):
        tag = bytes([1]) + bytes(6)
    return tag == fields["tag"]


def kdf(working, domain, obj, epoch):
    blocks = b"".join(
        bytes([domain, j]) + obj.to_bytes(6, "big") + epoch.to_bytes(8, "big") for j in range(2)
    )
    return ecb_encrypt(working, blocks)


def short_tag(key, iv, data):
    tag = AESGCM(key).encrypt(iv, b"", data)[:7]
    return bytes([1]) + bytes(6) if tag == bytes(7) else tag


def check_line(fields):
    counter = fields["page_major_line_minor"]
    page = int.from_bytes(counter[:6], "big")
    major = int.from_bytes(counter[6:14], "big")
    key = kdf(fields["working"], 0x10, page, major)
    iv = bytes([0x01, counter[14], counter[15]]) + bytes(9)
    cipher = AESGCM(key).encrypt(iv, fields["plain"], None)[:64]
    tag = AESGCM(key).encrypt(iv, b"", cipher)[:8]
    return cipher == fields["cipher"] and tag == fields["tag"]


def check_block(fields):
    major = int.from_bytes(fields["major"], "big")
    minors = fields["minors"]

    # minor n occupies bits 64 + 7n to 70 + 7n, bit b being bit b % 8 of byte b // 8
    bits = major | sum(minor << (64 + 7 * n) for n, minor in enumerate(minors))
    block = bits.to_bytes(64, "little")
    key = kdf(fields["tree_key"], 0x20, int.from_bytes(fields["page"], "big"), major)
    iv = bytes([0x02]) + sum(minors).to_bytes(2, "big") + bytes(9)
    return block == fields["block"] and short_tag(key, iv, block) == fields["tag"]


def check_node(fields):
    version = int.from_bytes(fields["version"], "big")
    node = version.to_bytes(8, "little") + fields["children"]
    key = kdf(fields["tree_key"], 0x21, int.from_bytes(fields["level_index"], "big"), version >> 7)
    iv = bytes([0x03, version & 0x7F]) + bytes(10)
    return node == fields["node"] and short_tag(key, iv, node) == fields["tag"]


def check_geometry(fields):
    pages_log2, levels = fields["pages_levels"]
    addresses = fields["first_last"]
    offset = 0
    for level in range(1, levels + 1):
        nodes = 2 ** (pages_log2 - 3 * level)
        first = int.from_bytes(addresses[16 * (level - 1) : 16 * (level - 1) + 8], "big")
        last = int.from_bytes(addresses[16 * (level - 1) + 8 : 16 * level], "big")
        if first != 64 * offset or last != 64 * (offset + nodes - 1):
            return False
        offset += nodes
    return nodes == 8


CHECKS = {
    "xts": check_xts,
    "activate": check_activate,
    "kdf": check_kdf,
    "ctr": check_ctr,
    "meta": check_meta,
    "line": check_line,
    "block": check_block,
    "node": check_node,
    "geometry": check_geometry,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", nargs="?", type=Path, default=DEFAULT_VECTORS)
    args = parser.parse_args()

    passed = failed = 0
    for line in args.vectors.read_text().splitlines():
        if not line.strip():
            continue
        kind, name, *items = line.split()
        fields = dict(item.split("=", 1) for item in items)
        fields = {key: bytes.fromhex(value) for key, value in fields.items()}
        if CHECKS[kind](fields):
            passed += 1
            print(f"PASS {kind} {name}")
        else:
            failed += 1
            print(f"FAIL {kind} {name}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
