#!/usr/bin/env python3

import argparse
import random

SEWS = [8, 16, 32, 64]
LMUL_NAMES = {-3: "mf8", -2: "mf4", -1: "mf2", 0: "m1", 1: "m2", 2: "m4", 3: "m8"}
SCRATCH = "DATA_BASE + 0x40000"
SCRATCH_BYTES = 0x10000
# Every address stays inside the scratch area for the largest build.
VLEN_MAX = 1024


def vlmax(sew, lmul):
    return (VLEN_MAX << lmul if lmul >= 0 else VLEN_MAX >> -lmul) // sew


def regs(emul):
    return 1 << emul if emul > 0 else 1


class Generator:
    def __init__(self, seed, length, one_field=False):
        self.rng = random.Random(seed)
        self.length = length
        self.one_field = one_field
        self.lines = []
        self.sew = 8
        self.lmul = 0
        self.avl = 1

    def emit(self, text):
        self.lines.append("  " + text)

    # The draw is made in both modes, so seeds keep their programs.
    def draw_fields(self, choices):
        fields = self.rng.choice(choices)
        return 1 if self.one_field else fields

    # VTYPE
    def set_vtype(self, sew=None, lmul=None, avl=None):
        rng = self.rng
        if sew is None:
            sew = rng.choice(SEWS)
            lmul = rng.choice([l for l in range(-3, 4) if l >= 0 or sew <= 64 >> -l])
        if avl is None:
            top = vlmax(sew, lmul)
            avl = rng.choice([1, 2, 3, 5, 8, 17, top // 2 + 1, top - 1, top, 1 << 20])
            avl = max(avl, 1)
        self.sew, self.lmul, self.avl = sew, lmul, avl
        self.emit(f"li t0, {avl}")
        policy = rng.choice(["tu, mu", "ta, ma", "tu, ma", "ta, mu"])
        self.emit(f"vsetvli t1, t0, e{sew}, {LMUL_NAMES[lmul]}, {policy}")

    def max_elements(self):
        return min(self.avl, vlmax(self.sew, self.lmul))

    # REGISTERS
    def group(self, count, avoid=()):
        rng = self.rng
        step = 1
        while step < count:
            step *= 2
        choices = [r for r in range(0, 33 - count, step)
                   if all(r + count <= a or a + n <= r for a, n in avoid)]
        return rng.choice(choices)

    def mask(self, store, vd, count):
        if self.rng.random() < 0.4 and (store or vd > 0):
            return ", v0.t"
        return ""

    def maybe_vstart(self):
        if self.rng.random() < 0.15:
            self.emit(f"li t2, {self.rng.randrange(0, 8)}")
            self.emit("csrw vstart, t2")

    def base(self, span_low, span_high, align):
        low = -span_low
        high = SCRATCH_BYTES - span_high
        offset = self.rng.randrange(max(low, 0), max(high, 1))
        offset -= offset % align
        self.emit(f"li a1, {SCRATCH} + {offset}")

    # ACCESSES
    def unit(self):
        rng = self.rng
        store = rng.random() < 0.4
        eew = rng.choice(SEWS)
        emul = eew.bit_length() - self.sew.bit_length() + self.lmul
        fields = self.draw_fields([1, 1, 2, 3, 4, 5, 6, 7, 8])
        if emul < -3 or emul > 3 or fields * regs(emul) > 8:
            return
        vd = self.group(fields * regs(emul) if fields > 1 else regs(emul))
        vd -= vd % regs(emul)
        if vd + fields * regs(emul) > 32:
            return
        suffix = self.mask(store, vd, fields * regs(emul))
        span = self.max_elements() * fields * eew // 8
        self.base(0, span, eew // 8)
        first = rng.random() < 0.2 and not store
        name = ("vs" if store else "vl") + (f"seg{fields}" if fields > 1 else "") + f"e{eew}" + \
            ("ff" if first else "") + ".v"
        self.maybe_vstart()
        self.emit(f"{name} v{vd}, (a1){suffix}")

    def strided(self):
        rng = self.rng
        store = rng.random() < 0.4
        eew = rng.choice(SEWS)
        emul = eew.bit_length() - self.sew.bit_length() + self.lmul
        fields = self.draw_fields([1, 1, 1, 2, 3, 4, 5, 6, 7, 8])
        if emul < -3 or emul > 3 or fields * regs(emul) > 8:
            return
        vd = self.group(fields * regs(emul))
        vd -= vd % regs(emul)
        if vd + fields * regs(emul) > 32:
            return
        elements = self.max_elements()
        limit = max(1, 0x3000 // max(elements, 1))
        stride = rng.randrange(-limit, limit + 1)
        stride -= stride % (eew // 8)
        offset = 0x8000 + rng.randrange(-0x1000, 0x1000)
        offset -= offset % (eew // 8)
        self.emit(f"li a2, {stride}")
        self.emit(f"li a1, {SCRATCH} + {offset}")
        suffix = self.mask(store, vd, fields * regs(emul))
        name = ("vss" if store else "vls") + (f"seg{fields}" if fields > 1 else "") + f"e{eew}.v"
        self.maybe_vstart()
        self.emit(f"{name} v{vd}, (a1), a2{suffix}")

    def indexed(self):
        rng = self.rng
        store = rng.random() < 0.4
        ieew = rng.choice(SEWS)
        iemul = ieew.bit_length() - self.sew.bit_length() + self.lmul
        emul = self.lmul
        fields = self.draw_fields([1, 1, 1, 2, 3, 4, 5, 6, 7, 8])
        if iemul < -3 or iemul > 3 or fields * regs(emul) > 8:
            return
        sew, lmul, avl = self.sew, self.lmul, self.avl
        vs2 = self.group(regs(iemul), avoid=[(0, 1)])
        vs2 -= vs2 % regs(iemul)
        avoid = [(vs2, regs(iemul))] if not store else []
        vd = self.group(fields * regs(emul), avoid=avoid)
        vd -= vd % regs(emul)
        if vd + fields * regs(emul) > 32 or (not store and vd < vs2 + regs(iemul) and vs2 < vd + fields * regs(emul)):
            return
        suffix = self.mask(store, vd, fields * regs(emul))

        # indices below 24 KiB, aligned to the data element
        top = min(0x5fff, (1 << ieew) - 1)
        self.set_vtype(ieew, iemul, avl)
        self.emit("la a0, pattern")
        self.emit(f"vle{ieew}.v v{vs2}, (a0)")
        self.emit(f"li t2, {top & ~(sew // 8 - 1)}")
        self.emit(f"vand.vx v{vs2}, v{vs2}, t2")
        self.set_vtype(sew, lmul, avl)
        self.base(0, 0x6000 + fields * 8, sew // 8)
        kind = rng.choice(["u", "o"])
        name = ("vs" if store else "vl") + kind + "x" + (f"seg{fields}" if fields > 1 else "") + f"ei{ieew}.v"
        self.maybe_vstart()
        self.emit(f"{name} v{vd}, (a1), v{vs2}{suffix}")

    def whole(self):
        rng = self.rng
        store = rng.random() < 0.4
        fields = rng.choice([1, 2, 4, 8])
        eew = 8 if store else rng.choice(SEWS)
        vd = self.group(fields)
        self.base(0, fields * VLEN_MAX // 8, eew // 8)
        if rng.random() < 0.2:
            self.emit("li t2, 0x20")
            self.emit("vsetvl t1, zero, t2")
            self.maybe_vstart()
            name = f"vs{fields}r.v" if store else f"vl{fields}re{eew}.v"
            self.emit(f"{name} v{vd}, (a1)")
            self.set_vtype(self.sew, self.lmul, self.avl)
            return
        self.maybe_vstart()
        name = f"vs{fields}r.v" if store else f"vl{fields}re{eew}.v"
        self.emit(f"{name} v{vd}, (a1)")

    def masks(self):
        store = self.rng.random() < 0.5
        vd = self.group(1)
        self.base(0, 128, 1)
        self.maybe_vstart()
        self.emit(f"{'vsm' if store else 'vlm'}.v v{vd}, (a1)")

    def fault(self):
        # a load or store that runs into the page with A clear
        rng = self.rng
        eew = self.sew
        elements = self.max_elements()
        back = rng.randrange(0, elements) * eew // 8
        self.emit(f"li a1, FAULT_NOA_PAGE - {back}")
        vd = self.group(regs(self.lmul))
        vd -= vd % regs(self.lmul)
        if rng.random() < 0.5:
            self.emit(f"vle{eew}ff.v v{vd}, (a1)" if rng.random() < 0.5 else f"vle{eew}.v v{vd}, (a1)")
        else:
            self.emit(f"li a2, {eew // 8 * rng.choice([1, 2, 3])}")
            self.emit(f"vsse{eew}.v v{vd}, (a1), a2")

    def perturb(self):
        vd = self.group(regs(self.lmul))
        vd -= vd % regs(self.lmul)
        self.emit(f"vadd.vi v{vd}, v{vd}, {self.rng.randrange(-16, 16)}")

    def step(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.12:
            self.set_vtype()
        elif choice < 0.30:
            self.unit()
        elif choice < 0.48:
            self.strided()
        elif choice < 0.70:
            self.indexed()
        elif choice < 0.78:
            self.whole()
        elif choice < 0.83:
            self.masks()
        elif choice < 0.87:
            self.fault()
        elif choice < 0.89:
            # a scalar store into lines that gathers may hold
            offset = rng.randrange(0, 0x6000, 8)
            self.emit(f"li a1, {SCRATCH} + {offset}")
            self.emit(f"li t2, {rng.randrange(0, 1 << 32)}")
            self.emit("sd t2, 0(a1)")
        elif choice < 0.92:
            self.emit("li t2, -1")
            self.emit("vsetvli t1, t2, e8, m1, tu, mu")
            self.emit("la a0, pattern")
            self.emit(f"addi a0, a0, {rng.randrange(0, 512)}")
            self.emit("vle8.v v0, (a0)")
            self.set_vtype(self.sew, self.lmul, self.avl)
        else:
            self.perturb()

    def program(self):
        out = ['#include "common/test.h"', "", "TEST_BEGIN"]
        self.emit("li s11, -1")

        # scratch area from the pattern, registers from the pattern
        self.emit("vsetvli t1, s11, e8, m8, tu, mu")
        self.emit("la a0, pattern")
        self.emit("vle8.v v8, (a0)")
        self.emit(f"li a1, {SCRATCH}")
        self.emit("li t3, 0")
        self.emit(f"li t4, {SCRATCH_BYTES}")
        self.emit("1:")
        self.emit("add a2, a1, t3")
        self.emit("vse8.v v8, (a2)")
        self.emit("vadd.vi v8, v8, 5")
        self.emit("add t3, t3, t1")
        self.emit("blt t3, t4, 1b")
        self.emit("li a1, FAULT_NOA_PAGE - 4096")
        self.emit("vse8.v v8, (a1)")
        for r in range(0, 32, 8):
            self.emit(f"vle8.v v{r}, (a0)")
            self.emit("addi a0, a0, 64")
        self.set_vtype()
        for _ in range(self.length):
            self.step()
        self.emit("TEST_PASS")
        out += self.lines
        out += ["", '  .section .testdata, "aw", @progbits', "  .align 6", "pattern:",
                "  PATTERN_BYTES(2048, 37, 11)", ""]
        return "\n".join(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=300)
    parser.add_argument("--one-field", action="store_true", help="no segment accesses")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.out, "w") as f:
        f.write(Generator(args.seed, args.length, args.one_field).program())


if __name__ == "__main__":
    main()
