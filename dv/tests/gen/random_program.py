#!/usr/bin/env python3

import argparse
import random

SEWS = [8, 16, 32, 64]
LMULS = ["mf8", "mf4", "mf2", "m1", "m2", "m4", "m8"]
LMUL_LOG2 = {"mf8": -3, "mf4": -2, "mf2": -1, "m1": 0, "m2": 1, "m4": 2, "m8": 3}

BINARY = {
    "vadd": "vxi", "vsub": "vx", "vrsub": "xi", "vand": "vxi", "vor": "vxi",
    "vxor": "vxi", "vsll": "vxi", "vsrl": "vxi", "vsra": "vxi",
    "vminu": "vx", "vmin": "vx", "vmaxu": "vx", "vmax": "vx",
}
SHIFTS = {"vsll", "vsrl", "vsra"}
SCALARS = ["s4", "s5", "s6", "s7"]

# Instructions beyond the implemented list, for checking the model's full set
FULL_BINARY = {
    "vsaddu": "vxi", "vsadd": "vxi", "vssubu": "vx", "vssub": "vx", "vssrl": "vxi",
    "vssra": "vxi", "vaaddu": "vx", "vaadd": "vx", "vasubu": "vx", "vasub": "vx",
    "vmul": "vx", "vmulh": "vx", "vmulhu": "vx", "vmulhsu": "vx", "vsmul": "vx",
    "vdivu": "vx", "vdiv": "vx", "vremu": "vx", "vrem": "vx",
    "vmacc": "vx", "vnmsac": "vx", "vmadd": "vx", "vnmsub": "vx",
}
FULL_UNSIGNED_IMM = {"vssrl", "vssra"}
NO_SEW64 = {"vmulh", "vmulhu", "vmulhsu", "vsmul"}
COMPARES = {
    "vmseq": "vxi", "vmsne": "vxi", "vmsltu": "vx", "vmslt": "vx", "vmsleu": "vxi",
    "vmsle": "vxi", "vmsgtu": "xi", "vmsgt": "xi",
}
WIDEN = ["vwaddu", "vwadd", "vwsubu", "vwsub", "vwmulu", "vwmul", "vwmulsu"]
WIDEN_WIDE = ["vwaddu", "vwadd", "vwsubu", "vwsub"]
WIDEN_MACC = ["vwmaccu", "vwmacc", "vwmaccsu"]
NARROW = ["vnsrl", "vnsra", "vnclipu", "vnclip"]
REDUCE = ["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu",
          "vredmax"]
MASK_LOGIC = ["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"]

# Arithmetic classes for --classes, each a set of FULL_BINARY names or a
# group of steps of its own
FIXED = ["vsaddu", "vsadd", "vssubu", "vssub", "vssrl", "vssra", "vaaddu", "vaadd", "vasubu",
         "vasub", "vsmul"]
MULTIPLY = ["vmul", "vmulh", "vmulhu", "vmulhsu", "vmacc", "vnmsac", "vmadd", "vnmsub"]
DIVIDE = ["vdivu", "vdiv", "vremu", "vrem"]
CLASSES = ["alu", "fixed", "saturate", "mul", "div", "widen", "extend", "mask", "xlu", "narrow",
           "wholemove", "pressure"]
SCRATCH_BYTES = 0x8000


class Generator:
    def __init__(self, seed, length, full=False, classes=None):
        self.full = full
        self.classes = classes or []
        self.rng = random.Random(seed)
        self.length = length
        self.lines = []
        self.sew = 8
        self.lmul = "m1"

    def emit(self, text):
        self.lines.append("  " + text)

    def legal_lmuls(self, sew):
        return [l for l in LMULS if LMUL_LOG2[l] >= 0 or sew <= (64 >> -LMUL_LOG2[l])]

    def group(self, emul_log2, allow_v0=False):
        size = 1 << max(emul_log2, 0)
        # An occasional unaligned group must trap on both sides.
        if self.rng.random() < 0.02 and size > 1:
            return self.rng.randrange(1, 32 - size)
        low = 0 if allow_v0 else 1
        choices = [r for r in range(low, 32) if r % size == 0 and r + size <= 32]
        return self.rng.choice(choices)

    def mask_suffix(self, vd):
        if self.rng.random() < 0.35 and (vd != 0 or self.rng.random() < 0.05):
            return ", v0.t"
        return ""

    def set_vtype(self):
        self.sew = self.rng.choice(SEWS)
        if "pressure" in self.classes:
            self.lmul = self.rng.choice(["m4", "m8"])
        else:
            self.lmul = self.rng.choice(self.legal_lmuls(self.sew))
        tail = self.rng.choice(["tu", "ta"])
        mask = self.rng.choice(["mu", "ma"])
        vtype = f"e{self.sew}, {self.lmul}, {tail}, {mask}"
        if self.classes:
            self.set_edge_vl(vtype)
            return
        pick = self.rng.random()
        if pick < 0.4:
            self.emit(f"vsetvli t1, s11, {vtype}")
        elif pick < 0.55:
            self.emit(f"vsetivli t1, {self.rng.randrange(0, 32)}, {vtype}")
        else:
            self.emit(f"li t0, {self.rng.randrange(0, 2200)}")
            self.emit(f"vsetvli t1, t0, {vtype}")

    # vl of 0, 1, VLMAX - 1 and VLMAX as often as a random one
    def set_edge_vl(self, vtype):
        pick = self.rng.randrange(5)
        if pick == 0:
            self.emit(f"vsetivli t1, 0, {vtype}")
        elif pick == 1:
            self.emit(f"vsetivli t1, 1, {vtype}")
        elif pick == 2:
            self.emit(f"vsetvli t1, s11, {vtype}")
        elif pick == 3:
            self.emit(f"vsetvli t1, s11, {vtype}")
            self.emit("addi t1, t1, -1")
            self.emit(f"vsetvli t1, t1, {vtype}")
        else:
            self.emit(f"li t0, {self.rng.randrange(0, 2200)}")
            self.emit(f"vsetvli t1, t0, {vtype}")

    def binary_from(self, names):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        name = rng.choice(names)
        if name in NO_SEW64 and self.sew == 64 and rng.random() < 0.9:
            return
        form = rng.choice(FULL_BINARY[name])
        vd = self.group(lmul)
        vs2 = self.group(lmul, allow_v0=True)
        suffix = self.mask_suffix(vd)
        x = rng.choice(SCALARS)
        if form == "v":
            self.emit(f"{name}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif form == "x":
            order = f"{x}, v{vs2}" if name in ("vmacc", "vnmsac", "vmadd", "vnmsub") else f"v{vs2}, {x}"
            self.emit(f"{name}.vx v{vd}, {order}{suffix}")
        else:
            imm = rng.randrange(32) if name in FULL_UNSIGNED_IMM else rng.randrange(-16, 16)
            self.emit(f"{name}.vi v{vd}, v{vs2}, {imm}{suffix}")

    def read_vxsat(self):
        self.emit("csrr a1, vxsat")
        self.emit("add s8, s8, a1")
        if self.rng.random() < 0.5:
            self.emit("csrwi vxsat, 0")

    def widen_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        if self.sew > 32 or lmul > 2:
            if rng.random() < 0.9:
                return
        x = rng.choice(SCALARS)
        vd = self.group(min(lmul + 1, 3))
        vs2 = self.group(lmul, allow_v0=True)
        suffix = self.mask_suffix(vd)
        choice = rng.randrange(9)
        if choice == 0:
            self.emit(f"{rng.choice(WIDEN)}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif choice == 1:
            self.emit(f"{rng.choice(WIDEN)}.vx v{vd}, v{vs2}, {x}{suffix}")
        elif choice == 2:
            self.emit(f"{rng.choice(WIDEN_WIDE)}.wv v{vd}, v{self.group(min(lmul + 1, 3))}, v{vs2}{suffix}")
        elif choice == 3:
            self.emit(f"{rng.choice(WIDEN_WIDE)}.wx v{vd}, v{self.group(min(lmul + 1, 3))}, {x}{suffix}")
        elif choice == 4:
            self.emit(f"{rng.choice(WIDEN_MACC)}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif choice == 5:
            self.emit(f"{rng.choice(WIDEN_MACC + ['vwmaccus'])}.vx v{vd}, {x}, v{vs2}{suffix}")
        elif choice in (6, 7):
            vd = self.group(lmul)
            suffix = self.mask_suffix(vd)
            name = rng.choice(["vnsrl", "vnsra"])
            form = rng.choice(["wv", "wx", "wi"])
            second = {"wv": f"v{self.group(lmul, allow_v0=True)}", "wx": x,
                      "wi": str(rng.randrange(32))}[form]
            self.emit(f"{name}.{form} v{vd}, v{self.group(min(lmul + 1, 3))}, {second}{suffix}")
        else:
            self.extend_step()

    def extend_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        factor = rng.choice([2, 4, 8])
        vd = self.group(lmul)
        vs2 = self.group(lmul - factor.bit_length() + 1, allow_v0=True)
        self.emit(f"{rng.choice(['vzext', 'vsext'])}.vf{factor} v{vd}, v{vs2}{self.mask_suffix(vd)}")

    def fixed_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        pick = rng.random()
        if pick < 0.1:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")
        elif pick < 0.3 and (self.sew <= 32 and lmul <= 2 or rng.random() < 0.1):
            vd = self.group(lmul)
            suffix = self.mask_suffix(vd)
            form = rng.choice(["wv", "wx", "wi"])
            second = {"wv": f"v{self.group(lmul, allow_v0=True)}", "wx": rng.choice(SCALARS),
                      "wi": str(rng.randrange(32))}[form]
            self.emit(f"{rng.choice(['vnclipu', 'vnclip'])}.{form} v{vd}, "
                      f"v{self.group(min(lmul + 1, 3))}, {second}{suffix}")
        else:
            self.binary_from(FIXED)
        if rng.random() < 0.3:
            self.read_vxsat()

    # Single-width fixed point only, with vxrm and vcsr writes, vxsat and
    # vcsr reads, and a new mask now and then
    def saturate_step(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.1:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")
        elif pick < 0.13:
            self.emit(f"csrwi vcsr, {rng.randrange(8)}")
        elif pick < 0.18:
            self.emit(f"vmv1r.v v0, v{rng.randrange(1, 32)}")
        else:
            self.binary_from(FIXED)
        pick = rng.random()
        if pick < 0.25:
            self.read_vxsat()
        elif pick < 0.3:
            self.emit("csrr a1, vcsr")
            self.emit("add s8, s8, a1")

    # Narrowing shifts and clips of every form, with the legal overlap of
    # the lowest wide register and now and then a reserved one
    def narrow_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        pick = rng.random()
        if pick < 0.08:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")
            return
        if pick < 0.3:
            self.arithmetic()
            return
        if (self.sew > 32 or lmul > 2) and rng.random() < 0.9:
            return
        wide_lmul = min(lmul + 1, 3)
        vs2 = self.group(wide_lmul, allow_v0=True)
        vd = self.group(lmul)
        overlap = rng.random()
        if overlap < 0.15 and vs2 != 0:
            vd = vs2
        elif overlap < 0.2 and lmul >= 0 and vs2 + (1 << lmul) < 32:
            vd = vs2 + (1 << lmul)
        suffix = self.mask_suffix(vd)
        form = rng.choice(["wv", "wx", "wi"])
        second = {"wv": f"v{self.group(lmul, allow_v0=True)}", "wx": rng.choice(SCALARS),
                  "wi": str(rng.randrange(32))}[form]
        self.emit(f"{rng.choice(NARROW)}.{form} v{vd}, v{vs2}, {second}{suffix}")
        if rng.random() < 0.25:
            self.read_vxsat()

    # Whole-register moves of every count between aligned groups, with
    # work that reads and writes the same registers in between
    def whole_move_step(self):
        rng = self.rng
        if rng.random() < 0.4:
            self.arithmetic()
            return
        count = rng.choice([1, 2, 4, 8])
        vd = rng.randrange(0, 32, count)
        vs2 = rng.randrange(0, 32, count)
        # An occasional misaligned group must trap on both sides.
        if count > 1 and rng.random() < 0.03:
            vd = rng.randrange(1, 32 - count)
        self.emit(f"vmv{count}r.v v{vd}, v{vs2}")

    # Long-latency work on large groups that keeps the arithmetic queue
    # full: widening multiplies and multiply-adds from LMUL 4, vsmul,
    # saturating adds, compares and remainders, between whole-register stores
    def pressure_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        pick = rng.random()
        if pick < 0.15:
            count = rng.choice([1, 2, 4, 8])
            offset = rng.randrange(0, SCRATCH_BYTES - 8192, 64)
            self.emit(f"li t2, {offset}")
            self.emit("add t2, t2, s2")
            self.emit(f"vs{count}r.v v{rng.randrange(0, 32, count)}, (t2)")
        elif pick < 0.45 and self.sew <= 32 and lmul <= 2:
            vd = self.group(lmul + 1)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = self.mask_suffix(vd)
            if rng.random() < 0.5:
                name = rng.choice(["vwmulu", "vwmul", "vwmulsu"])
                self.emit(f"{name}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
            else:
                self.emit(f"{rng.choice(WIDEN_MACC)}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif pick < 0.6:
            self.binary_from(["vsmul", "vsadd", "vsaddu"])
        elif pick < 0.75:
            self.full_step_kind(1)
        elif pick < 0.85:
            self.binary_from(["vrem", "vremu"])
        else:
            self.binary_from(["vmul", "vmacc", "vmadd"])

    def mask_step(self):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        pick = rng.randrange(6)
        if pick < 2:
            self.full_step_kind(1)
        elif pick == 2:
            self.full_step_kind(2)
        elif pick == 3:
            self.full_step_kind(7)
        elif pick == 4:
            vd = self.group(lmul)
            self.emit(f"vid.v v{vd}{self.mask_suffix(vd)}")
        else:
            self.emit(f"vmv.s.x v{rng.randrange(32)}, {rng.choice(SCALARS)}")

    def class_step(self):
        name = self.rng.choice(self.classes)
        if name == "alu":
            if self.rng.random() < 0.7:
                self.arithmetic()
            else:
                self.merge()
        elif name == "fixed":
            self.fixed_step()
        elif name == "saturate":
            self.saturate_step()
        elif name == "mul":
            self.binary_from(MULTIPLY)
        elif name == "div":
            self.binary_from(DIVIDE)
        elif name == "widen":
            self.widen_step()
        elif name == "extend":
            self.extend_step()
        elif name == "narrow":
            self.narrow_step()
        elif name == "wholemove":
            self.whole_move_step()
        elif name == "pressure":
            self.pressure_step()
        elif name == "xlu":
            # reductions, mask prefix ops, slides and compress, gathers, moves
            self.full_step_kind(self.rng.choice([6, 8, 9, 10, 11]))
        else:
            self.mask_step()

    def arithmetic(self):
        lmul = LMUL_LOG2[self.lmul]
        name = self.rng.choice(sorted(BINARY))
        form = self.rng.choice(BINARY[name])
        vd = self.group(lmul)
        vs2 = self.group(lmul, allow_v0=True)
        suffix = self.mask_suffix(vd)
        if form == "v":
            self.emit(f"{name}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif form == "x":
            self.emit(f"{name}.vx v{vd}, v{vs2}, {self.rng.choice(SCALARS)}{suffix}")
        else:
            imm = self.rng.randrange(0, 32) if name in SHIFTS else self.rng.randrange(-16, 16)
            self.emit(f"{name}.vi v{vd}, v{vs2}, {imm}{suffix}")

    def merge(self):
        lmul = LMUL_LOG2[self.lmul]
        vd = self.group(lmul)
        form = self.rng.choice("vxi")
        if self.rng.random() < 0.5:
            vs2 = self.group(lmul, allow_v0=True)
            if form == "v":
                self.emit(f"vmerge.vvm v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}, v0")
            elif form == "x":
                self.emit(f"vmerge.vxm v{vd}, v{vs2}, {self.rng.choice(SCALARS)}, v0")
            else:
                self.emit(f"vmerge.vim v{vd}, v{vs2}, {self.rng.randrange(-16, 16)}, v0")
        elif form == "v":
            self.emit(f"vmv.v.v v{vd}, v{self.group(lmul, allow_v0=True)}")
        elif form == "x":
            self.emit(f"vmv.v.x v{vd}, {self.rng.choice(SCALARS)}")
        else:
            self.emit(f"vmv.v.i v{vd}, {self.rng.randrange(-16, 16)}")

    def scalar_move(self):
        self.emit(f"vmv.x.s a1, v{self.rng.randrange(0, 32)}")
        self.emit("add s8, s8, a1")
        self.emit(f"xor {self.rng.choice(SCALARS)}, s8, a1")

    def memory(self, store):
        eew = self.rng.choice(SEWS)
        emul = eew.bit_length() - self.sew.bit_length() + LMUL_LOG2[self.lmul]
        if emul < -3 or emul > 3:
            if self.rng.random() < 0.9:
                return
            emul = 0
        vd = self.group(emul)
        suffix = self.mask_suffix(vd) if not store else (", v0.t" if self.rng.random() < 0.35 else "")
        base = "s2"
        if not store and self.rng.random() < 0.4:
            base = "a0"
            offset = self.rng.randrange(0, 1024, eew // 8)
        else:
            offset = self.rng.randrange(0, SCRATCH_BYTES - 8192, eew // 8)
        self.emit(f"li t2, {offset}")
        self.emit(f"add t2, t2, {base}")
        op = "vse" if store else "vle"
        self.emit(f"{op}{eew}.v v{vd}, (t2){suffix}")

    def full_step(self):
        self.full_step_kind(self.rng.randrange(14))

    def full_step_kind(self, kind):
        rng = self.rng
        lmul = LMUL_LOG2[self.lmul]
        sew = self.sew
        x = rng.choice(SCALARS)
        if kind == 0:
            name = rng.choice(sorted(FULL_BINARY))
            if name in NO_SEW64 and sew == 64:
                return
            form = rng.choice(FULL_BINARY[name])
            vd = self.group(lmul)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = self.mask_suffix(vd)
            if form == "v":
                self.emit(f"{name}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
            elif form == "x":
                order = f"{x}, v{vs2}" if name in ("vmacc", "vnmsac", "vmadd", "vnmsub") else f"v{vs2}, {x}"
                self.emit(f"{name}.vx v{vd}, {order}{suffix}")
            else:
                imm = rng.randrange(32) if name in FULL_UNSIGNED_IMM else rng.randrange(-16, 16)
                self.emit(f"{name}.vi v{vd}, v{vs2}, {imm}{suffix}")
        elif kind == 1:
            name = rng.choice(sorted(COMPARES))
            form = rng.choice(COMPARES[name])
            vd = rng.randrange(32)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = ", v0.t" if rng.random() < 0.3 else ""
            if form == "v":
                self.emit(f"{name}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
            elif form == "x":
                self.emit(f"{name}.vx v{vd}, v{vs2}, {x}{suffix}")
            else:
                self.emit(f"{name}.vi v{vd}, v{vs2}, {rng.randrange(-16, 16)}{suffix}")
        elif kind == 2:
            vd = self.group(lmul)
            vs2 = self.group(lmul, allow_v0=True)
            op = rng.choice(["vadc.vvm", "vadc.vxm", "vadc.vim", "vsbc.vvm", "vsbc.vxm",
                             "vmadc.vvm", "vmadc.vv", "vmadc.vx", "vmsbc.vvm", "vmsbc.vx"])
            if op.startswith("vm"):
                vd = rng.randrange(32)
            second = {"v": f"v{self.group(lmul, allow_v0=True)}", "x": x,
                      "i": str(rng.randrange(-16, 16))}[op.split(".")[1][1]]
            carry = ", v0" if op.endswith("m") else ""
            self.emit(f"{op} v{vd}, v{vs2}, {second}{carry}")
        elif kind == 3 and sew <= 32 and lmul <= 2:
            vd = self.group(lmul + 1)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = self.mask_suffix(vd)
            choice = rng.randrange(4)
            if choice == 0:
                self.emit(f"{rng.choice(WIDEN)}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
            elif choice == 1:
                self.emit(f"{rng.choice(WIDEN)}.vx v{vd}, v{vs2}, {x}{suffix}")
            elif choice == 2:
                self.emit(f"{rng.choice(WIDEN_WIDE)}.wv v{vd}, v{self.group(lmul + 1)}, v{vs2}{suffix}")
            else:
                self.emit(f"{rng.choice(WIDEN_MACC)}.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
        elif kind == 4 and sew <= 32 and lmul <= 2:
            vd = self.group(lmul)
            vs2 = self.group(lmul + 1)
            suffix = self.mask_suffix(vd)
            name = rng.choice(NARROW)
            form = rng.choice(["wv", "wx", "wi"])
            second = {"wv": f"v{self.group(lmul, allow_v0=True)}", "wx": x,
                      "wi": str(rng.randrange(32))}[form]
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {second}{suffix}")
        elif kind == 5:
            factor = rng.choice([2, 4, 8])
            vd = self.group(lmul)
            vs2 = self.group(lmul - factor.bit_length() + 1, allow_v0=True)
            self.emit(f"{rng.choice(['vzext', 'vsext'])}.vf{factor} v{vd}, v{vs2}{self.mask_suffix(vd)}")
        elif kind == 6:
            vs2 = self.group(lmul, allow_v0=True)
            suffix = ", v0.t" if rng.random() < 0.3 else ""
            if sew <= 32 and rng.random() < 0.25:
                name = rng.choice(["vwredsumu", "vwredsum"])
            else:
                name = rng.choice(REDUCE)
            self.emit(f"{name}.vs v{rng.randrange(32)}, v{vs2}, v{rng.randrange(32)}{suffix}")
        elif kind == 7:
            self.emit(f"{rng.choice(MASK_LOGIC)}.mm v{rng.randrange(32)}, v{rng.randrange(32)}, v{rng.randrange(32)}")
        elif kind == 8:
            vd = rng.randrange(1, 32)
            suffix = ", v0.t" if rng.random() < 0.3 else ""
            choice = rng.randrange(5)
            if choice == 0:
                self.emit(f"{rng.choice(['vmsbf', 'vmsif', 'vmsof'])}.m v{vd}, v{rng.randrange(32)}{suffix}")
            elif choice == 1:
                vd = self.group(lmul)
                self.emit(f"viota.m v{vd}, v{rng.randrange(32)}{self.mask_suffix(vd)}")
            elif choice == 2:
                vd = self.group(lmul)
                self.emit(f"vid.v v{vd}{self.mask_suffix(vd)}")
            elif choice == 3:
                self.emit(f"vcpop.m a1, v{rng.randrange(32)}{suffix}")
                self.emit("add s8, s8, a1")
            else:
                self.emit(f"vfirst.m a1, v{rng.randrange(32)}{suffix}")
                self.emit("add s8, s8, a1")
        elif kind == 9:
            vd = self.group(lmul)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = self.mask_suffix(vd)
            choice = rng.randrange(7)
            if choice == 0:
                self.emit(f"vslideup.vi v{vd}, v{vs2}, {rng.randrange(32)}{suffix}")
            elif choice == 1:
                self.emit(f"vslidedown.vi v{vd}, v{vs2}, {rng.randrange(32)}{suffix}")
            elif choice == 2:
                self.emit(f"andi t3, {x}, 127")
                self.emit(f"vslideup.vx v{vd}, v{vs2}, t3{suffix}")
            elif choice == 3:
                index = x
                if rng.random() < 0.75:
                    self.emit(f"andi t3, {x}, 255")
                    index = "t3"
                self.emit(f"vslidedown.vx v{vd}, v{vs2}, {index}{suffix}")
            elif choice == 4:
                self.emit(f"vslide1up.vx v{vd}, v{vs2}, {x}{suffix}")
            elif choice == 5:
                self.emit(f"vslide1down.vx v{vd}, v{vs2}, {x}{suffix}")
            else:
                self.emit(f"vcompress.vm v{vd}, v{vs2}, v{rng.randrange(32)}")
        elif kind == 10:
            vd = self.group(lmul)
            vs2 = self.group(lmul, allow_v0=True)
            suffix = self.mask_suffix(vd)
            choice = rng.randrange(4)
            if choice == 0:
                self.emit(f"vrgather.vv v{vd}, v{vs2}, v{self.group(lmul, allow_v0=True)}{suffix}")
            elif choice == 1:
                # mostly small indices, sometimes the whole 64-bit register
                index = x
                if rng.random() < 0.75:
                    self.emit(f"andi t3, {x}, 63")
                    index = "t3"
                self.emit(f"vrgather.vx v{vd}, v{vs2}, {index}{suffix}")
            elif choice == 2:
                self.emit(f"vrgather.vi v{vd}, v{vs2}, {rng.randrange(32)}{suffix}")
            else:
                index = 4 - (sew.bit_length() - 1) + lmul
                self.emit(f"vrgatherei16.vv v{vd}, v{vs2}, v{self.group(index, allow_v0=True)}{suffix}")
        elif kind == 11:
            if rng.random() < 0.5:
                self.emit(f"vmv.s.x v{rng.randrange(32)}, {x}")
            else:
                count = rng.choice([1, 2, 4, 8])
                vd = rng.randrange(0, 32, count)
                self.emit(f"vmv{count}r.v v{vd}, v{rng.randrange(0, 32, count)}")
        elif kind == 12:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")
        else:
            self.full_memory()

    def full_memory(self):
        rng = self.rng
        eew = rng.choice(SEWS)
        emul = eew.bit_length() - self.sew.bit_length() + LMUL_LOG2[self.lmul]
        if emul < -3 or emul > 3:
            return
        choice = rng.randrange(6)
        offset = rng.randrange(0, SCRATCH_BYTES - 16384, 8)
        self.emit(f"li t2, {offset}")
        self.emit("add t2, t2, s2")
        if choice == 0:
            vd = self.group(emul)
            stride = rng.choice([0, eew // 8, 3 * eew // 8, -eew // 8, 64])
            self.emit(f"li t3, {stride}")
            op = rng.choice(["vlse", "vsse"])
            suffix = self.mask_suffix(vd) if op == "vlse" else ""
            self.emit(f"{op}{eew}.v v{vd}, (t2), t3{suffix}")
        elif choice == 1:
            fields = rng.randrange(2, 9)
            regs = 1 << max(emul, 0)
            if fields * regs > 8:
                return
            vd = rng.randrange(1, 33 - fields * regs, regs) if regs <= 32 - fields * regs else 8
            op = rng.choice(["vlseg", "vsseg"])
            suffix = self.mask_suffix(vd) if op == "vlseg" else ""
            self.emit(f"{op}{fields}e{eew}.v v{vd}, (t2){suffix}")
        elif choice == 2:
            count = rng.choice([1, 2, 4, 8])
            vd = rng.randrange(0, 32, count)
            if rng.random() < 0.5:
                self.emit(f"vl{count}re{eew}.v v{vd}, (t2)")
            else:
                self.emit(f"vs{count}r.v v{vd}, (t2)")
        elif choice == 3:
            self.emit(f"{rng.choice(['vlm', 'vsm'])}.v v{rng.randrange(32)}, (t2)")
        elif choice == 4:
            vd = self.group(emul)
            self.emit(f"vle{eew}ff.v v{vd}, (t2){self.mask_suffix(vd)}")
        else:
            vd = self.group(emul)
            self.emit(f"vle{eew}ff.v v{vd}, (t2)")

    def program(self):
        out = ['#include "common/test.h"', "", "TEST_BEGIN"]
        self.emit("li s11, -1")
        self.emit("li s2, DATA_BASE + 0x100000")
        self.emit("la a0, source")
        self.emit("vsetvli t1, s11, e8, m8, tu, mu")
        for reg in range(0, 32, 8):
            self.emit(f"vle8.v v{reg}, (a0)")
        self.emit("vsetvli t1, s11, e8, m1, tu, mu")
        self.emit("la a1, mask_pattern")
        self.emit("vle8.v v0, (a1)")
        for reg in SCALARS:
            self.emit(f"li {reg}, {self.rng.randrange(-(1 << 63), 1 << 63)}")
        self.emit("li s8, 0")
        self.set_vtype()
        for _ in range(self.length):
            pick = self.rng.random()
            if self.classes:
                if pick < 0.08:
                    self.set_vtype()
                elif pick < 0.12:
                    self.scalar_move()
                elif pick < 0.17:
                    self.memory(store=False)
                elif pick < 0.22:
                    self.memory(store=True)
                else:
                    self.class_step()
                continue
            if self.full and pick < 0.5:
                self.full_step()
            elif pick < 0.08:
                self.set_vtype()
            elif pick < 0.50:
                self.arithmetic()
            elif pick < 0.60:
                self.merge()
            elif pick < 0.66:
                self.scalar_move()
            elif pick < 0.83:
                self.memory(store=False)
            else:
                self.memory(store=True)
        self.emit("sd s8, 0(s2)")
        self.emit("TEST_PASS")
        out += self.lines
        out += [
            "",
            '  .section .testdata, "aw", @progbits',
            "  .align 6",
            "mask_pattern:",
            f"  PATTERN_BYTES(128, {self.rng.randrange(3, 255, 2)}, {self.rng.randrange(256)})",
            "source:",
            f"  PATTERN_BYTES(1024, {self.rng.randrange(3, 255, 2)}, {self.rng.randrange(256)})",
            "",
        ]
        return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description="Write a random vector test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=400)
    parser.add_argument("--full", action="store_true",
                        help="also use instructions the unit does not implement yet")
    parser.add_argument("--classes", default="",
                        help="comma-separated arithmetic classes, from " + ", ".join(CLASSES) +
                        ", with vl drawn from 0, 1, VLMAX - 1 and VLMAX as often as at random")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    classes = [c for c in args.classes.split(",") if c]
    for name in classes:
        if name not in CLASSES:
            parser.error(f"unknown class {name}")
    with open(args.out, "w") as handle:
        handle.write(Generator(args.seed, args.length, args.full, classes).program())


if __name__ == "__main__":
    main()
