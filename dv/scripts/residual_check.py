#!/usr/bin/env python3

import argparse
import sys

import numpy as np


def plaquette_column(stype, i, jj):
    return 2 * jj + ((i & 1) if stype == 0 else ((i + 1) & 1))


def plaquette_exists(stype, d, i, j):
    if i < 0 or j < 0 or i > d or j > d:
        return False
    if stype == 0:
        return (i + j) % 2 == 0 and 1 <= j <= d - 1
    return (i + j) % 2 == 1 and 1 <= i <= d - 1


def check_matrix(stype, d):
    matrix = np.zeros((128, 256), dtype=np.uint8)
    for b in range(128):
        i, jj = b >> 3, b & 7
        j = plaquette_column(stype, i, jj)
        if not plaquette_exists(stype, d, i, j):
            continue
        for r in (i - 1, i):
            for c in (j - 1, j):
                if 0 <= r < d and 0 <= c < d:
                    matrix[b, r * 16 + c] = 1
    return matrix


def logical_support(stype, d):
    support = np.zeros(256, dtype=np.uint8)
    for k in range(d):
        support[k if stype == 1 else k * 16] = 1
    return support


def bits(text, width):
    value = int(text, 16)
    return np.array([(value >> b) & 1 for b in range(width)], dtype=np.uint8)


def main():
    parser = argparse.ArgumentParser(description="Residual syndrome and logical parity of a tb_top dump")
    parser.add_argument("dump")
    args = parser.parse_args()

    matrices = {}
    rounds = {}
    frame = np.zeros((4, 2, 256), dtype=np.uint8)
    checks = 0
    mismatches = 0
    stream_ends = 0
    flips = np.zeros((4, 2), dtype=int)
    last_update = None

    def matrix(stype, d):
        if (stype, d) not in matrices:
            matrices[(stype, d)] = check_matrix(stype, d)
        return matrices[(stype, d)]

    with open(args.dump) as dump:
        for line in dump:
            field = line.split()
            if not field:
                continue
            if field[0] == "round":
                tag = int(field[1])
                rounds[tag] = (int(field[3]), bits(field[4], 256), bits(field[5], 256),
                               bits(field[6], 128), bits(field[7], 128))
            elif field[0] == "update":
                patch, stype = int(field[1]), int(field[2])
                frame[patch, stype] ^= bits(field[6], 256)
                last_update = (int(field[4]), int(field[5]))
            elif field[0] == "check":
                patch, stype, tag, d = (int(x) for x in field[1:5])
                pending = bits(field[5], 128)
                _, error_x, error_z, meas_x, meas_z = rounds[tag]
                errors = error_z if stype == 0 else error_x
                meas = meas_x if stype == 0 else meas_z
                net = errors ^ frame[patch, stype]
                syndrome = matrix(stype, d).dot(net) % 2
                checks += 1
                if not np.array_equal(syndrome ^ meas, pending):
                    mismatches += 1
                    print(f"residual mismatch: patch {patch} type {stype} round tag {tag}")
                status, stream_end = last_update
                if stream_end and status == 0 and not syndrome.any():
                    stream_ends += 1
                    flips[patch, stype] += int(net.dot(logical_support(stype, d)) % 2)

    print(f"residual checks {checks}, mismatches {mismatches}")
    print(f"stream ends with zero syndrome {stream_ends}")
    for patch in range(4):
        print(f"patch {patch}: logical flips X basis {flips[patch, 0]}, Z basis {flips[patch, 1]}")
    return 1 if mismatches or checks == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
