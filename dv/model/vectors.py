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


CHECKS = {
    "xts": check_xts,
    "activate": check_activate,
    "kdf": check_kdf,
    "ctr": check_ctr,
    "meta": check_meta,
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
