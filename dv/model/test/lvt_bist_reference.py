#!/usr/bin/env python3
"""Known values for the self-test generator and compressor checks.

Written from the Self-test section of the interface specification, without
the SystemVerilog model. The printed constants are typed into
lvt_model_bist_test.sv.
"""

MASK32 = 0xFFFF_FFFF


def lfsr_step(state):
    return (state >> 1) ^ (0x8020_0003 if state & 1 else 0)


def generator_start(seed, index):
    constant = (0x9E37_79B9 * (index + 1)) & MASK32
    value = seed ^ constant
    return value if value else constant


def generator_words(seed, index, count):
    state = generator_start(seed, index)
    words = []
    for _ in range(count):
        words.append(state)
        for _ in range(32):
            state = lfsr_step(state)
    return words


def misr(width, vectors):
    state = 0
    top = 1 << (width - 1)
    keep = (1 << width) - 1
    for vector in vectors:
        feedback = 0x1B if state & top else 0
        state = ((state << 1) ^ feedback ^ vector) & keep
    return state


def signature(width, state):
    value = 0
    for k in range(width - 1, -1, -1):
        top = value >> 31
        value = ((value << 1) | ((state >> k) & 1)) & MASK32
        if top:
            value ^= 0x04C1_1DB7
    return value


def main():
    for index in (0, 4, 8, 9):
        words = generator_words(1, index, 4)
        print(f"seed 1 generator {index}: " + " ".join(f"{w:08x}" for w in words))
    print(f"seed 0x9e3779b9 generator 0 start: {generator_start(0x9E37_79B9, 0):08x}")

    record_vectors = [(k * 0x1234_5678_9ABC) & ((1 << 44) - 1) for k in range(1, 9)]
    state = misr(64, record_vectors)
    print(f"record misr: {state:016x} signature {signature(64, state):08x}")

    wide = [(1 << 97) | (k << 40) | k for k in range(1, 6)]
    state = misr(98, wide)
    print(f"fe misr 98: {state:025x} signature {signature(98, state):08x}")
    wide = [(1 << 133) | (k << 70) | k for k in range(1, 6)]
    state = misr(134, wide)
    print(f"fe misr 134: {state:034x} signature {signature(134, state):08x}")


if __name__ == "__main__":
    main()
