#!/usr/bin/env python3
"""Generate the loop engine's Kalman program table, its reference model and its listing.

The Kalman programs are written below as straight-line binary32 operations on named values. This
script allocates the microsequencer's registers and writes three files from the same list:
rtl/loop/chp_loop_kalman_program.sv (the constant table), dv/loop/loop_kalman_ref.svh (the
operation list as testbench functions) and doc/loop_kalman_program.inc (the listing in the loop
engine document). Run it from the repository root after changing a program.
"""

import os
import struct
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

REGISTERS = 32
# Registers the loop record reads, kept for values pinned by name
PINNED = {"RegFrequencyNext": 26, "RegRateNext": 27, "RegBiasNext": 28, "RegCarrier": 29,
          "RegCodeDoppler": 30}

OPCODES = {"end": 0, "add": 1, "sub": 2, "mul": 3, "rcp": 4, "float": 5, "float_offset": 6,
           "fix": 7, "fix_offset": 8, "load_cfg": 9, "load_state": 10, "store": 11, "rates": 12,
           "move": 13, "dispatch": 14}


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


L5_HZ = 1176.45e6
PI = 3.141592653589793

# Operands beyond the registers: (code, SystemVerilog name in the model, meaning)
OPERANDS = {
    "ep": (32, "ep", "``pll_error`` in cycles"),
    "len": (35, "len", "``length_ms``"),
    "lenn": (62, "lenn", "length of the next interval in ms (see `Next interval`_)"),
    "wait": (63, "wait_ms", "wait in ms from the end of this interval to the start of the next (see `Next interval`_)"),
    "zero": (36, "32'h0000_0000", "+0"),
    "k_ms": (37, "32'h3A83_126F", "0.001"),
    "k_rate": (38, "32'h4351_EB92", "2^32 / 20.46 MHz"),
    "e_re": (40, "clamp_sum(packet.early.re)", "``early.re`` clamped to a 32-bit integer"),
    "e_im": (41, "clamp_sum(packet.early.im)", "``early.im`` clamped to a 32-bit integer"),
    "p_re": (42, "clamp_sum(packet.prompt.re)", "``prompt.re`` clamped to a 32-bit integer"),
    "p_im": (43, "clamp_sum(packet.prompt.im)", "``prompt.im`` clamped to a 32-bit integer"),
    "l_re": (44, "clamp_sum(packet.late.re)", "``late.re`` clamped to a 32-bit integer"),
    "l_im": (45, "clamp_sum(packet.late.im)", "``late.im`` clamped to a 32-bit integer"),
    "s": (46, "spacing", "early-late spacing in chips"),
    "hist3": (47, "hist3", "replica weight of ``u3`` in ms"),
    "hist2": (48, "hist2", "replica weight of ``u2`` in ms"),
    "hist1": (49, "hist1", "replica weight of ``u1`` in ms"),
    "lead2": (50, "lead2", "lead weight of ``u2`` in ms"),
    "lead1": (61, "lead1", "lead weight of ``u1`` in ms"),
    "tail": (60, "tail", "share of ``u2`` in the next step's span that lies in this interval, in ms"),
    "half": (51, "32'h%08X" % f32(0.5), "0.5"),
    "third": (52, "32'h%08X" % f32(1.0 / 3.0), "1/3"),
    "sixth": (53, "32'h%08X" % f32(1.0 / 6.0), "1/6"),
    "eighth": (54, "32'h%08X" % f32(0.125), "1/8"),
    "twentieth": (55, "32'h%08X" % f32(0.05), "1/20"),
    "one": (56, "32'h%08X" % f32(1.0), "1"),
    "k_white": (57, "32'h%08X" % f32(L5_HZ * L5_HZ / 2.0), "f_L5^2 / 2"),
    "k_walk": (58, "32'h%08X" % f32(2.0 * PI * PI * L5_HZ * L5_HZ), "2 pi^2 f_L5^2"),
    "minus_two": (59, "32'h%08X" % f32(-2.0), "-2"),
    "h0": (64, "glob[0]", "``LoopClockH0``"),
    "hm2": (65, "glob[1]", "``LoopClockHm2``"),
    "poly0": (66, "glob[2]", "``LoopCorrC0``"),
    "poly1": (67, "glob[3]", "``LoopCorrC1``"),
    "poly2": (68, "glob[4]", "``LoopCorrC2``"),
    "p0_code": (69, "glob[5]", "``LoopInitCode``"),
    "p0_phase": (70, "glob[6]", "``LoopInitPhase``"),
    "p0_doppler": (71, "glob[7]", "``LoopInitDoppler``"),
    "p0_rate": (72, "glob[8]", "``LoopInitRate``"),
}

# Loop state words and configuration slot words named in the programs
STATE = {"w": 0, "a": 1, "v": 2, "tau": 3, "phi": 4, "f": 5, "r": 6,
         "Ptt": 7, "Ptp": 8, "Ptf": 9, "Ptr": 10, "Ppp": 11, "Ppf": 12, "Ppr": 13, "Pff": 14,
         "Pfr": 15, "Prr": 16, "u1": 17, "u2": 18, "u3": 19, "c1": 20, "c2": 21, "c3": 22,
         "Tl": 23, "hl3": 24, "hl2": 25, "hl1": 26}
SLOT = {"A": 8, "qa": 11, "Rp": 12, "Rt": 13}


class Value:
    def __init__(self, name, pin=None):
        self.name = name
        self.pin = pin
        self.register = None
        self.last_use = -1


class Program:
    def __init__(self, name, entry):
        self.name = name
        self.entry = entry
        self.ops = []
        self.values = {}

    def _operand(self, x):
        if isinstance(x, Value):
            x.last_use = len(self.ops)
            return x
        if x in self.values and x in OPERANDS:
            sys.exit(f"{self.name}: {x} names both a value and an operand")
        if x in self.values:
            value = self.values[x]
            value.last_use = len(self.ops)
            return value
        if x not in OPERANDS:
            sys.exit(f"{self.name}: unknown operand {x}")
        return x

    def op(self, opcode, name, a=None, b=None, pin=None):
        a = self._operand(a) if a is not None else None
        b = self._operand(b) if b is not None else None
        result = None
        if name is not None:
            if name in self.values or name in OPERANDS:
                sys.exit(f"{self.name}: {name} defined twice")
            result = Value(name, pin)
            self.values[name] = result
        self.ops.append((opcode, result, a, b))
        return result

    def add(self, name, a, b, pin=None):
        return self.op("add", name, a, b, pin)

    def sub(self, name, a, b, pin=None):
        return self.op("sub", name, a, b, pin)

    def mul(self, name, a, b, pin=None):
        return self.op("mul", name, a, b, pin)

    def rcp(self, name, a):
        return self.op("rcp", name, a)

    def float(self, name, a):
        return self.op("float", name, a)

    def fix(self, name, a):
        return self.op("fix", name, a)

    def fix_offset(self, name, a):
        return self.op("fix_offset", name, a)

    def move(self, name, a, pin=None):
        return self.op("move", name, a, pin=pin)

    def load_state(self, name, word):
        self.ops.append(("load_state", self._new(name), STATE[word], None))

    def load_cfg(self, name, word):
        self.ops.append(("load_cfg", self._new(name), SLOT[word], None))

    def _new(self, name):
        value = Value(name)
        self.values[name] = value
        return value

    def store(self, word, a):
        self.ops.append(("store", STATE[word], self._operand(a), None))

    def rates(self, a, b):
        self.op("rates", None, a, b)

    def end(self):
        self.ops.append(("end", None, None, None))

    def dispatch(self):
        self.ops.append(("dispatch", None, None, None))

    # Linear scan: a register is free again once the last instruction reading it has issued
    def allocate(self):
        busy = {}
        for index, (opcode, result, a, b) in enumerate(self.ops):
            for value in (a, b):
                if isinstance(value, Value) and value.last_use == index and value.pin is None:
                    busy.pop(value.register, None)
            if isinstance(result, Value):
                if result.pin is not None:
                    result.register = PINNED[result.pin]
                else:
                    free = [r for r in range(REGISTERS)
                            if r not in busy and r not in PINNED.values()]
                    if not free:
                        sys.exit(f"{self.name}: out of registers at {result.name}")
                    result.register = free[0]
                    if result.last_use > index:
                        busy[result.register] = result
        return self


def kalman_enter():
    p = Program("KalmanEnter", 0)
    p.load_state("w", "w")
    p.load_state("a", "a")
    p.load_state("v", "v")
    p.load_cfg("A", "A")
    p.mul("aw", "A", "w")
    p.add("cw", "v", "aw")
    for word in ("tau", "phi"):
        p.store(word, "zero")
    p.store("f", "w")
    p.store("r", "a")
    p.store("Ptt", "p0_code")
    p.store("Ppp", "p0_phase")
    p.store("Pff", "p0_doppler")
    p.store("Prr", "p0_rate")
    for word in ("Ptp", "Ptf", "Ptr", "Ppf", "Ppr", "Pfr"):
        p.store(word, "zero")
    for word in ("u1", "u2", "u3"):
        p.store(word, "w")
    for word in ("c1", "c2", "c3"):
        p.store(word, "cw")
    p.mul("T", "len", "k_ms")
    p.mul("Th", "T", "half")
    p.store("Tl", "Th")
    p.store("hl3", "hist3")
    p.store("hl2", "tail")
    p.store("hl1", "zero")
    return p


def kalman_step():
    p = Program("Kalman", 0)
    # Span from the middle of the last interval to the middle of this one
    p.mul("T", "len", "k_ms")
    p.load_state("Tl", "Tl")
    p.mul("Th", "T", "half")
    p.add("D", "Tl", "Th")
    p.mul("DD", "D", "D")
    p.mul("g2", "DD", "half")
    p.load_cfg("A", "A")
    # Replica phase and code over the span
    p.load_state("hl3", "hl3")
    p.load_state("hl2", "hl2")
    p.load_state("hl1", "hl1")
    p.mul("w3", "hl3", "k_ms")
    p.sub("h2a", "hist2", "tail")
    p.add("h2b", "h2a", "hl2")
    p.mul("w2", "h2b", "k_ms")
    p.add("h1b", "hist1", "hl1")
    p.mul("w1", "h1b", "k_ms")
    p.load_state("u3", "u3")
    p.load_state("u2", "u2")
    p.load_state("u1", "u1")
    p.mul("rp3", "w3", "u3")
    p.mul("rp2", "w2", "u2")
    p.mul("rp1", "w1", "u1")
    p.add("rp4", "rp3", "rp2")
    p.add("Rphase", "rp4", "rp1")
    p.load_state("c3", "c3")
    p.load_state("c2", "c2")
    p.load_state("c1", "c1")
    p.mul("rc3", "w3", "c3")
    p.mul("rc2", "w2", "c2")
    p.mul("rc1", "w1", "c1")
    p.add("rc4", "rc3", "rc2")
    p.add("Rcode", "rc4", "rc1")
    # State prediction
    p.load_state("tau", "tau")
    p.load_state("phi", "phi")
    p.load_state("f", "f")
    p.load_state("r", "r")
    p.mul("df", "D", "f")
    p.mul("dr", "g2", "r")
    p.add("adv", "df", "dr")
    p.add("ph1", "phi", "adv")
    p.sub("phi_p", "ph1", "Rphase")
    p.mul("cadv", "A", "adv")
    p.add("ta1", "tau", "cadv")
    p.sub("tau_p", "ta1", "Rcode")
    p.mul("fr", "D", "r")
    p.add("f_p", "f", "fr")
    # Process noise
    p.mul("T3", "DD", "D")
    p.mul("T4", "DD", "DD")
    p.mul("T5", "T4", "D")
    p.load_cfg("qa", "qa")
    p.mul("Sf", "h0", "k_white")
    p.mul("Sg", "hm2", "k_walk")
    p.mul("Qrr", "qa", "D")
    p.mul("Qfr", "qa", "g2")
    p.mul("T3s", "T3", "sixth")
    p.mul("Qpr", "qa", "T3s")
    p.mul("T3t", "T3", "third")
    p.mul("q1", "Sg", "D")
    p.mul("q2", "qa", "T3t")
    p.add("Qff", "q1", "q2")
    p.mul("q3", "Sg", "g2")
    p.mul("T4e", "T4", "eighth")
    p.mul("q4", "qa", "T4e")
    p.add("Qpf", "q3", "q4")
    p.mul("q5", "Sf", "D")
    p.mul("q6", "Sg", "T3t")
    p.mul("T5t", "T5", "twentieth")
    p.mul("q7", "qa", "T5t")
    p.add("q8", "q5", "q6")
    p.add("Qpp", "q8", "q7")
    # Covariance prediction
    p.load_state("Pfr", "Pfr")
    p.load_state("Prr", "Prr")
    p.load_state("Pff", "Pff")
    p.mul("ua1", "D", "Pfr")
    p.mul("ua2", "g2", "Prr")
    p.add("ua", "ua1", "ua2")
    p.mul("uf1", "D", "Pff")
    p.mul("uf2", "g2", "Pfr")
    p.add("uf", "uf1", "uf2")
    p.mul("gp1", "D", "uf")
    p.mul("gp2", "g2", "ua")
    p.add("gpg", "gp1", "gp2")
    p.add("Prr_p", "Prr", "Qrr")
    p.mul("sf1", "D", "Prr")
    p.add("sfr", "Pfr", "sf1")
    p.add("Pfr_p", "sfr", "Qfr")
    p.add("sf2", "Pfr", "sfr")
    p.mul("sf3", "D", "sf2")
    p.add("sf4", "Pff", "sf3")
    p.add("Pff_p", "sf4", "Qff")
    p.load_state("Ppf", "Ppf")
    p.load_state("Ppr", "Ppr")
    p.load_state("Ppp", "Ppp")
    p.mul("up1", "D", "Ppf")
    p.mul("up2", "g2", "Ppr")
    p.add("up", "up1", "up2")
    p.add("pr1", "Ppr", "ua")
    p.add("Ppr_p", "pr1", "Qpr")
    p.mul("pf1", "D", "Ppr")
    p.add("pf2", "Ppf", "pf1")
    p.mul("Tua", "D", "ua")
    p.add("uft", "uf", "Tua")
    p.add("pf3", "pf2", "uft")
    p.add("Ppf_p", "pf3", "Qpf")
    p.add("pp1", "up", "up")
    p.add("pp2", "Ppp", "pp1")
    p.add("pp3", "pp2", "gpg")
    p.add("Ppp_p", "pp3", "Qpp")
    p.load_state("Ptf", "Ptf")
    p.load_state("Ptr", "Ptr")
    p.load_state("Ptp", "Ptp")
    p.load_state("Ptt", "Ptt")
    p.mul("ut1", "D", "Ptf")
    p.mul("ut2", "g2", "Ptr")
    p.add("ut", "ut1", "ut2")
    p.mul("Qtr", "A", "Qpr")
    p.mul("Qtf", "A", "Qpf")
    p.mul("Qtp", "A", "Qpp")
    p.mul("Qtt", "A", "Qtp")
    p.mul("tr1", "A", "ua")
    p.add("tr2", "Ptr", "tr1")
    p.add("Ptr_p", "tr2", "Qtr")
    p.mul("tf1", "D", "Ptr")
    p.add("tf2", "Ptf", "tf1")
    p.mul("tf3", "A", "uft")
    p.add("tf4", "tf2", "tf3")
    p.add("Ptf_p", "tf4", "Qtf")
    p.mul("tp1", "A", "up")
    p.mul("tp2", "A", "gpg")
    p.add("tp3", "Ptp", "ut")
    p.add("tp4", "tp3", "tp1")
    p.add("tp5", "tp4", "tp2")
    p.add("Ptp_p", "tp5", "Qtp")
    p.mul("tt1", "A", "ut")
    p.add("tt2", "tt1", "tt1")
    p.mul("tt3", "A", "tp2")
    p.add("tt4", "Ptt", "tt2")
    p.add("tt5", "tt4", "tt3")
    p.add("Ptt_p", "tt5", "Qtt")
    # Phase measurement
    p.load_cfg("Rp", "Rp")
    p.add("S1", "Ppp_p", "Rp")
    p.rcp("r1", "S1")
    p.sub("i1", "ep", "phi_p")
    p.mul("kt", "Ptp_p", "r1")
    p.mul("kp", "Ppp_p", "r1")
    p.mul("kf", "Ppf_p", "r1")
    p.mul("kr", "Ppr_p", "r1")
    p.mul("xt", "kt", "i1")
    p.mul("xp", "kp", "i1")
    p.mul("xf", "kf", "i1")
    p.mul("xr", "kr", "i1")
    p.add("tau_1", "tau_p", "xt")
    p.add("phi_1", "phi_p", "xp")
    p.add("f_1", "f_p", "xf")
    p.add("r_1", "r", "xr")
    for name, k, m in (("Ptt", "kt", "Ptp"), ("Ptp", "kt", "Ppp"), ("Ptf", "kt", "Ppf"),
                       ("Ptr", "kt", "Ppr"), ("Ppp", "kp", "Ppp"), ("Ppf", "kp", "Ppf"),
                       ("Ppr", "kp", "Ppr"), ("Pff", "kf", "Ppf"), ("Pfr", "kf", "Ppr"),
                       ("Prr", "kr", "Ppr")):
        p.mul("d" + name, k, m + "_p")
        p.sub(name + "_1", name + "_p", "d" + name)
    # Code measurement with the correlation polynomial
    p.float("er", "e_re")
    p.float("lr", "l_re")
    p.float("ei", "e_im")
    p.float("li", "l_im")
    p.float("pr", "p_re")
    p.float("pi", "p_im")
    p.sub("dre", "er", "lr")
    p.sub("dim", "ei", "li")
    p.mul("n1", "dre", "pr")
    p.mul("n2", "dim", "pi")
    p.mul("e1", "pr", "pr")
    p.mul("e2", "pi", "pi")
    p.add("n3", "n1", "n2")
    p.add("e3", "e1", "e2")
    p.mul("num", "n3", "poly0")
    p.add("den", "e3", "one")
    p.mul("b1", "poly2", "s")
    p.add("b2", "poly1", "b1")
    p.mul("beta", "b2", "minus_two")
    p.load_cfg("Rt", "Rt")
    p.add("S2", "Ptt_1", "Rt")
    p.mul("bd", "beta", "den")
    p.mul("S2b", "bd", "S2")
    p.rcp("r2", "S2b")
    p.add("lw", "lenn", "wait")
    p.mul("Tn", "lw", "k_ms")
    p.mul("bt", "bd", "tau_1")
    p.sub("i2", "num", "bt")
    p.mul("g", "i2", "r2")
    p.mul("q", "bd", "r2")
    p.mul("yt", "Ptt_1", "g")
    p.mul("yp", "Ptp_1", "g")
    p.mul("yf", "Ptf_1", "g")
    p.mul("yr", "Ptr_1", "g")
    p.add("tau_2", "tau_1", "yt")
    p.add("phi_2", "phi_1", "yp", pin="RegBiasNext")
    p.add("f_2", "f_1", "yf", pin="RegFrequencyNext")
    p.add("r_2", "r_1", "yr", pin="RegRateNext")
    p.mul("nt", "Ptt_1", "q")
    p.mul("np", "Ptp_1", "q")
    p.mul("nf", "Ptf_1", "q")
    p.mul("nr", "Ptr_1", "q")
    for name, n, m in (("Ptt", "nt", "Ptt"), ("Ptp", "nt", "Ptp"), ("Ptf", "nt", "Ptf"),
                       ("Ptr", "nt", "Ptr"), ("Ppp", "np", "Ptp"), ("Ppf", "np", "Ptf"),
                       ("Ppr", "np", "Ptr"), ("Pff", "nf", "Ptf"), ("Pfr", "nf", "Ptr"),
                       ("Prr", "nr", "Ptr")):
        p.mul("e" + name, n, m + "_1")
        p.sub(name + "_2", name + "_1", "e" + name)
    # New rates: predict to where they take effect and steer the phases out until the next rates
    # take effect, over the wait and the next interval
    p.rcp("rT", "Tn")
    p.load_state("u2b", "u2")
    p.load_state("u1b", "u1")
    p.load_state("c2b", "c2")
    p.load_state("c1b", "c1")
    p.add("ds", "Th", "k_ms")
    p.mul("ds1", "ds", "ds")
    p.mul("ds2", "ds1", "half")
    p.mul("v2", "lead2", "k_ms")
    p.mul("v1", "lead1", "k_ms")
    p.mul("lp2", "v2", "u2b")
    p.mul("lp1", "v1", "u1b")
    p.add("Lphase", "lp2", "lp1")
    p.mul("lc2", "v2", "c2b")
    p.mul("lc1", "v1", "c1b")
    p.add("Lcode", "lc2", "lc1")
    p.mul("sa1", "f_2", "ds")
    p.mul("sa2", "r_2", "ds2")
    p.add("sadv", "sa1", "sa2")
    p.add("es1", "phi_2", "sadv")
    p.sub("es", "es1", "Lphase")
    p.mul("cs1", "A", "sadv")
    p.add("ts1", "tau_2", "cs1")
    p.sub("ts", "ts1", "Lcode")
    p.mul("Tnh", "Tn", "half")
    p.add("lead", "ds", "Tnh")
    p.mul("fm1", "r_2", "lead")
    p.add("fm", "f_2", "fm1")
    p.mul("pc", "es", "rT")
    p.add("u", "fm", "pc", pin="RegCarrier")
    p.mul("cm", "A", "fm")
    p.mul("cc", "ts", "rT")
    p.add("cn", "cm", "cc")
    p.mul("y", "u", "k_rate")
    p.mul("z", "cn", "k_rate", pin="RegCodeDoppler")
    p.fix("cf", "y")
    p.fix_offset("cr", "z")
    p.rates("cf", "cr")
    p.mul("Wk", "wait", "k_ms")
    p.add("Tw", "Th", "Wk")
    for word, name in (("tau", "tau_2"), ("phi", "phi_2"), ("f", "f_2"), ("r", "r_2"),
                       ("Ptt", "Ptt_2"), ("Ptp", "Ptp_2"), ("Ptf", "Ptf_2"), ("Ptr", "Ptr_2"),
                       ("Ppp", "Ppp_2"), ("Ppf", "Ppf_2"), ("Ppr", "Ppr_2"), ("Pff", "Pff_2"),
                       ("Pfr", "Pfr_2"), ("Prr", "Prr_2"), ("u3", "u2b"), ("u2", "u1b"),
                       ("u1", "u"), ("c3", "c2b"), ("c2", "c1b"), ("c1", "cn"),
                       ("Tl", "Tw"), ("hl3", "hist3"), ("hl2", "tail"), ("hl1", "wait")):
        p.store(word, name)
    p.end()
    return p


def kalman_leave():
    p = Program("KalmanLeave", 0)
    p.load_state("f", "f")
    p.load_state("r", "r")
    p.load_state("u1", "u1")
    p.load_state("c1", "c1")
    p.load_cfg("A", "A")
    p.mul("au", "A", "u1")
    p.sub("v", "c1", "au")
    p.store("w", "f")
    p.store("a", "r")
    p.store("v", "v")
    p.dispatch()
    return p


def operand_code(x):
    if isinstance(x, Value):
        return x.register
    return OPERANDS[x][0]


def encode(op):
    opcode, result, a, b = op
    destination = 0
    source_a = OPERANDS["zero"][0]
    source_b = OPERANDS["zero"][0]
    if opcode in ("load_cfg", "load_state"):
        destination = result.register
        source_a = a
    elif opcode == "store":
        destination = result
        source_a = operand_code(a)
    else:
        if isinstance(result, Value):
            destination = result.register
        if a is not None:
            source_a = operand_code(a)
        if b is not None:
            source_b = operand_code(b)
    return OPCODES[opcode], destination, source_a, source_b


def sv_operand(x):
    if isinstance(x, Value):
        return x.name
    return OPERANDS[x][1]


def doc_operand(x):
    if isinstance(x, Value):
        return x.name
    return x


STATE_NAMES = {v: k for k, v in STATE.items()}
SLOT_NAMES = {v: k for k, v in SLOT.items()}


def doc_line(op):
    opcode, result, a, b = op
    if opcode == "load_state":
        return f"{result.name} = state {STATE_NAMES[a]}"
    if opcode == "load_cfg":
        return f"{result.name} = slot {SLOT_NAMES[a]}"
    if opcode == "store":
        return f"store {STATE_NAMES[result]} = {doc_operand(a)}"
    if opcode == "rates":
        return f"write carrier_freq = {doc_operand(a)}, code_rate = {doc_operand(b)}"
    if opcode == "end":
        return "end"
    if opcode == "dispatch":
        return "continue with the program of the job's loop type"
    symbol = {"add": "+", "sub": "-", "mul": "*"}
    if opcode in symbol:
        return f"{result.name} = {doc_operand(a)} {symbol[opcode]} {doc_operand(b)}"
    return f"{result.name} = {opcode}({doc_operand(a)})"


def sv_line(op):
    opcode, result, a, b = op
    if opcode == "load_state":
        return f"{result.name} = st[{a}];"
    if opcode == "load_cfg":
        return f"{result.name} = slot[{a}];"
    if opcode == "store":
        return f"next_words[{result}] = {sv_operand(a)};"
    if opcode == "rates":
        return f"result.carrier_freq = {sv_operand(a)};\n    result.code_rate = {sv_operand(b)};"
    if opcode in ("end", "dispatch"):
        return None
    call = {"add": "run.fadd", "sub": "run.fsub", "mul": "run.fmul", "rcp": "run.frcp"}
    if opcode in call:
        args = ", ".join(sv_operand(x) for x in (a, b) if x is not None)
        return f"{result.name} = {call[opcode]}({args});"
    if opcode in ("float", "float_offset"):
        return f"{result.name} = run.note(from_integer({sv_operand(a)}, 1'b{int(opcode != 'float')}));"
    if opcode in ("fix", "fix_offset"):
        return f"{result.name} = to_integer({sv_operand(a)}, 1'b{int(opcode != 'fix')});"
    if opcode == "move":
        return f"{result.name} = {sv_operand(a)};"
    sys.exit(f"no model line for {opcode}")


def main():
    programs = [kalman_enter(), kalman_step(), kalman_leave()]
    address = 0
    for program in programs:
        program.allocate()
        program.entry = address
        address += len(program.ops)
    if address > 512:
        sys.exit("Kalman programs exceed 512 instructions")

    table = []
    for program in programs:
        table.append(f"      // {program.name}")
        for index, op in enumerate(program.ops):
            opcode, destination, source_a, source_b = encode(op)
            word = (opcode << 19) | (destination << 14) | (source_a << 7) | source_b
            table.append(f"      9'd{program.entry + index}: instruction = 23'h{word:06X};")
    rtl = f"""// Loop engine Kalman program table, written by scripts/loop_kalman_program.py

module chp_loop_kalman_program
  import chp_loop_pkg::*;
(
    input logic [8:0] address,
    output instruction_t instruction
);

  // verilog_format: off
  always_comb begin
    instruction = '{{opcode: OpEnd, destination: '0, source_a: OperandZero, source_b: OperandZero}};
    case (address)
{chr(10).join(table)}
      default: ;
    endcase
  end
  // verilog_format: on

endmodule
"""
    with open(os.path.join(ROOT, "rtl", "loop", "chp_loop_kalman_program.sv"), "w") as handle:
        handle.write(rtl)

    entries = "\n".join(f"  localparam int unsigned Kalman{p.name.replace('Kalman', '') or 'Step'}"
                        f"Offset = {p.entry};" for p in programs)
    print(entries)

    model = ["// Kalman programs as reference functions, written by scripts/loop_kalman_program.py", ""]
    for program in programs:
        names = sorted(program.values)
        model.append(f"static function void model_{program.name.lower()}(input word_t st[32], "
                     "input slot_t slot, input word_t glob[9], input packet_t packet, input word_t ep,")
        model.append("    input word_t len, input word_t lenn, input word_t wait_ms, input word_t spacing, input word_t hist3,")
        model.append("    input word_t hist2,")
        model.append("    input word_t hist1, input word_t lead2, input word_t lead1, input word_t tail,")
        model.append("    input program_run run,")
        model.append("    inout word_t next_words[32], inout outcome_t result);")
        for chunk in range(0, len(names), 8):
            model.append("  word_t " + ", ".join(names[chunk:chunk + 8]) + ";")
        model.append("  /* verilator no_inline_task */")
        for op in program.ops:
            line = sv_line(op)
            if line:
                model.append("  " + line)
        for value, pin in (("f_2", "next.frequency"), ("r_2", "next.rate"), ("phi_2", "next.bias"),
                           ("u", "carrier"), ("z", "code_doppler")):
            if program.name == "Kalman":
                model.append(f"  result.{pin} = {value};")
        model.append("endfunction")
        model.append("")
    with open(os.path.join(ROOT, "dv", "loop", "loop_kalman_ref.svh"), "w") as handle:
        handle.write("\n".join(model))

    listing = [".. Written by scripts/loop_kalman_program.py from its program list.", "",
               ".. list-table::", "   :header-rows: 1", "", "   * - Operand", "     - Value"]
    for key, (_, sv_name, meaning) in OPERANDS.items():
        if key in ("len", "zero", "k_ms", "k_rate"):
            continue
        text = meaning if not sv_name.startswith("32'h") else f"{meaning} (0x{sv_name[4:].replace('_', '')})"
        listing += [f"   * - ``{key}``", f"     - {text}"]
    listing.append("")
    for program in programs:
        listing.append(f"{program.name}:")
        listing.append("")
        listing.append("::")
        listing.append("")
        for index, op in enumerate(program.ops):
            listing.append(f"   {index + 1:3d}  {doc_line(op)}")
        listing.append("")
    with open(os.path.join(ROOT, "doc", "loop_kalman_program.inc"), "w") as handle:
        handle.write("\n".join(listing))
    for program in programs:
        print(f"{program.name}: {len(program.ops)} instructions at {program.entry}")


if __name__ == "__main__":
    main()
