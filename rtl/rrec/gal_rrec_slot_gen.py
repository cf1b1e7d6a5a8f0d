#!/usr/bin/env python3
"""Search the slot swizzle of the root buffer in gal_rrec.

Entry 16 * g + (j ^ swizzle[g]) of a root buffer sits in slot j of segment g.
The search finds a swizzle under which the 16 lanes of every aligned beat of
every code length land in 16 different slots. Segments 16 to 63 only hold
N = 512 or 1,024, where any value works, so they are kept at zero. The result is
printed as the SlotSwizzle table of gal_rrec.sv.
"""

SUB_BLOCK = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
             12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]
LANES = 16
LOG_N_MAX = 10
SEGMENTS = (1 << LOG_N_MAX) // LANES
FREE_SEGMENTS = 16


def position(n_log2, beat, lane):
    block = (1 << n_log2) // 32
    m = LANES * beat + lane
    return SUB_BLOCK[m // block] * block + m % block


def conflict_free(swizzle):
    for n_log2 in range(5, LOG_N_MAX + 1):
        for beat in range((1 << n_log2) // LANES):
            slots = set()
            for lane in range(LANES):
                p = position(n_log2, beat, lane)
                segment = p // LANES
                if segment not in swizzle:
                    continue
                slot = (p % LANES) ^ swizzle[segment]
                if slot in slots:
                    return False
                slots.add(slot)
    return True


def search():
    swizzle = {g: 0 for g in range(FREE_SEGMENTS, SEGMENTS)}

    def place(segment):
        if segment == FREE_SEGMENTS:
            return True
        for value in range(LANES):
            swizzle[segment] = value
            if conflict_free(swizzle) and place(segment + 1):
                return True
        del swizzle[segment]
        return False

    if not place(0):
        raise SystemExit("no conflict-free swizzle")
    return [swizzle[g] for g in range(SEGMENTS)]


def main():
    swizzle = search()
    print(f"  localparam logic [LaneW-1:0] SlotSwizzle[{SEGMENTS}] = '{{")
    print(",\n".join(f"      4'd{value}" for value in swizzle))
    print("  };")


if __name__ == "__main__":
    main()
