#!/usr/bin/env python3
import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import sgr  # noqa: E402

CHAINS = 2
CHAIN_PES = 8
PES = CHAINS * CHAIN_PES
CBIN_MAX = 64
K_MAX = 128
DEPTH_D = 128
DEPTH_U = 640
ADM_LAT = 3
D_W = sgr.SGR_D_W
PF_M_W = sgr.PF_M_W
PF_E_W = sgr.PF_E_W
PART_W = sgr.SGR_U_W
NRG_W = sgr.NRG_W


def mask(width):
    return (1 << width) - 1


def dq_word(d, man, exp):
    return ((exp & mask(PF_E_W)) << (PF_M_W + D_W)) | (man << D_W) | d


def dq_fields(word):
    return word & mask(D_W), (word >> D_W) & mask(PF_M_W), sgr.to_signed(word >> (D_W + PF_M_W), PF_E_W)


def u_word(re, im):
    return ((im & mask(PART_W)) << PART_W) | (re & mask(PART_W))


def u_fields(word):
    return sgr.to_signed(word, PART_W), sgr.to_signed(word >> PART_W, PART_W)


def layout(n):
    """(pe offset in the chain, bank, offset) of every state entry (j, i) of a bin, from the layout rules."""
    where = {}
    for pe in range(CHAIN_PES):
        low, high = pe, n - 1 - pe
        if low > high:
            continue
        where[(low, low)] = (pe, "d", 0)
        for col in range(low + 1, n):
            where[(low, col)] = (pe, "u", col - low - 1)
        if high != low:
            where[(high, high)] = (pe, "d", 1)
            for col in range(high + 1, n):
                where[(high, col)] = (pe, "u", (n - 1 - low) + col - high - 1)
    return where


class Store:
    """The state store seen from its ports, one clock at a time."""

    def __init__(self):
        self.swept = [[True] * CBIN_MAX for _ in range(CHAINS)]
        self.fence = False
        self.d = [[None] * DEPTH_D for _ in range(PES)]
        self.u = [[None] * DEPTH_U for _ in range(PES)]
        self.table = sgr.TrainState(2, K_MAX)  # e and T of every bin as last written
        self.modes = [(4, 4, True), (4, 4, True)]
        self.gen = 0
        self.idle = True

    def admit(self, chain, cbin, energy, lam):
        k = 2 * cbin + chain
        if self.swept[chain][cbin]:
            self.table.e[k] = 0
            self.table.t[k] = 0
        return self.table.admit(k, energy, lam)

    def read_d(self, pe, addr):
        if self.swept[pe // CHAIN_PES][addr >> 1]:
            return 0
        return self.d[pe][addr]

    def read_u(self, pe, addr, cbin):
        if self.swept[pe // CHAIN_PES][cbin]:
            return 0
        return self.u[pe][addr]

    def table_words(self, addr):
        """The four words of state table entry addr >> 2, for the mode of the current generation."""
        n, k_log2, train = self.modes[self.gen]
        if not train:
            return [0, 0, 0, 0]
        col, row, k = (addr >> 2) & 15, (addr >> 6) & 15, addr >> 10
        state = sgr.TrainState(n, 1 << k_log2)
        if k < (1 << k_log2) and row < n and col < n:
            chain, cbin = k & 1, k >> 1
            if not self.swept[chain][cbin]:
                state.e[k] = self.table.e[k]
                state.t[k] = self.table.t[k]
                place = layout(n).get((row, col))
                if place is not None:
                    pe, bank, offset = place
                    pe += chain * CHAIN_PES
                    if bank == "d":
                        d, man, exp = dq_fields(self.d[pe][2 * cbin + offset])
                        state.d[k][row] = d
                        state.q[k][row] = (man, exp)
                    elif cbin * (n - 1) + offset < DEPTH_U:
                        state.u[k][row][col] = u_fields(self.u[pe][cbin * (n - 1) + offset])
        return state.words(k, row, col)


class Schedule:
    """Clock-by-clock commands for the testbench, checked against the store model."""

    def __init__(self, rng):
        self.rng = rng
        self.store = Store()
        self.lines = []
        self.busy = [set() for _ in range(CHAINS)]
        self.table_free = 0
        self.stats = {"adm": 0, "read": 0, "table": 0, "err": 0}

    def clock(self, tokens=(), writes=(), retires=(), sweep=False, clear=False, idle=None):
        """One clock: reads and admissions see the state at its start, updates land at its end."""
        st = self.store
        if idle is not None:
            st.idle = idle
            tokens = list(tokens) + [f"idle:{int(idle)}"]
        out = list(tokens)
        for kind, pe, addr, data in writes:
            out.append(f"{kind}w:{pe}:{addr}:{data:x}")
        for chain, cbin in retires:
            out.append(f"ret:{chain}:{cbin}")
        if sweep:
            out.append("sweep")
        if clear:
            out.append("clear")
        self.lines.append("C " + " ".join(out))
        open_ = not st.fence and not clear
        if open_:
            for kind, pe, addr, data in writes:
                (st.d if kind == "d" else st.u)[pe][addr] = data
        if clear or sweep:
            st.swept = [[True] * CBIN_MAX for _ in range(CHAINS)]
            for chain in range(CHAINS):
                self.busy[chain].clear()
        elif not st.fence:
            for chain, cbin in retires:
                st.swept[chain][cbin] = False
                self.busy[chain].discard(cbin)
        if clear:
            st.fence = True
        elif st.idle:
            st.fence = False

    def idle_clocks(self, count):
        for _ in range(count):
            self.clock()

    def adm_token(self, chain, cbin, energy, lam):
        shift, exp = self.store.admit(chain, cbin, energy, lam)
        self.busy[chain].add(cbin)
        self.stats["adm"] += 1
        return f"adm:{chain}:{cbin}:{energy:x}:{lam:x}:{shift}:{exp}"

    def read_tokens(self, pe, addr=None, uaddr=None, ubin=None):
        st = self.store
        out = []
        if addr is not None:
            out.append(f"dr:{pe}:{addr}:{st.read_d(pe, addr):x}")
        if uaddr is not None:
            out.append(f"ur:{pe}:{uaddr}:{ubin}:{st.read_u(pe, uaddr, ubin):x}")
        self.stats["read"] += len(out)
        return out

    def table(self, addr, write=False, err=None, hold_reads=None):
        """A table access and the clocks it needs; state must not change meanwhile."""
        st = self.store
        if err is None:
            err = write or not st.idle
        data = 0 if err else sum(w << (32 * n) for n, w in enumerate(st.table_words(addr)))
        word = 0 if err else (data >> (32 * (addr & 3))) & mask(32)
        self.stats["table"] += 1
        self.stats["err"] += int(err)
        first = [f"tbl:{int(write)}:{addr:x}:{int(err)}:{word:x}"]
        for step in range(8):
            tokens = first if step == 0 else []
            if hold_reads is not None:
                tokens = tokens + [f"dr:{hold_reads}:0:{st.read_d(hold_reads, 0):x}"]
            self.clock(tokens)

    def poke(self, chain, cbin, exp, trace):
        k = 2 * cbin + chain
        self.store.table.e[k] = exp
        self.store.table.t[k] = trace
        self.lines.append(f"P {chain} {cbin} {exp} {trace:x}")

    def mode(self, gen, n, k_log2, train=True):
        self.store.modes[gen] = (n, k_log2, train)
        self.lines.append(f"M {gen} {n} {k_log2} {int(train)}")

    def set_gen(self, gen):
        self.store.gen = gen
        self.lines.append(f"G {gen}")


def log_energy(rng, top=NRG_W):
    if rng.random() < 0.08:
        return 0
    bits = rng.randint(1, top)
    return rng.randrange(1 << (bits - 1), 1 << bits)


LAMBDAS = [0xFF00, 0xFFFF, 0x8000, 0xFFF0, 0x0000, 0xC000]


def case_adm(sch, rng):
    """Admissions on both chains against the model: random bins and energies, then corner runs."""
    st = sch.store
    sch.clock(idle=False)

    # Random rows with several in flight per chain; each retires after its answer.
    pending = []
    for step in range(1500):
        tokens = []
        retires = []
        for chain in range(CHAINS):
            free = [b for b in range(CBIN_MAX) if b not in sch.busy[chain]]
            if free and rng.random() < 0.6:
                cbin = rng.choice(free)
                lam = rng.choice(LAMBDAS) if rng.random() < 0.8 else rng.randrange(1 << 16)
                tokens.append(sch.adm_token(chain, cbin, log_energy(rng), lam))
                pending.append((step + ADM_LAT + 1 + rng.randint(0, 20), chain, cbin))
        due = [p for p in pending if p[0] <= step]
        for chain in range(CHAINS):
            mine = [p for p in due if p[1] == chain]
            if mine:
                pick = mine[0]
                retires.append((chain, pick[2]))
                pending.remove(pick)
        sch.clock(tokens, retires=retires)
    while pending:
        retires = []
        for chain in range(CHAINS):
            mine = [p for p in pending if p[1] == chain]
            if mine:
                retires.append((chain, mine[0][2]))
                pending.remove(mine[0])
        sch.clock(retires=retires)

    # Runs on fixed bins: tiny rows saturate at EXP_MIN, full rows shift down
    # each time, an all-zero bin never moves, and a silent bin decays.
    runs = [
        (0, 3, lambda i: 1, 0xFF00),
        (1, 3, lambda i: (1 << NRG_W) - 1, 0xFFFF),
        (0, 7, lambda i: 0, 0xFF00),
        (1, 9, lambda i: (1 << 30) if i < 4 else 0, 0x8000),
        (0, 11, lambda i: rng.randrange(1 << NRG_W) >> rng.randint(0, NRG_W - 4), 0xFFF0),
    ]
    for row in range(60):
        for chain, cbin, energy, lam in runs:
            sch.clock([sch.adm_token(chain, cbin, energy(row), lam)])
            sch.idle_clocks(ADM_LAT)
            sch.clock(retires=[(chain, cbin)])

    # EXP_MAX cannot be reached from the largest row energy, so the table of two
    # bins is loaded directly once each has retired a row.
    top = 1 << (D_W - 1)
    for chain, cbin, exp, trace in [(0, 20, 30, top + 12345), (1, 21, 31, 2 * top - 1),
                                    (0, 22, 29, top + 7), (1, 23, -32, 5)]:
        for energy in [(1 << NRG_W) - 1, 1 << 20]:
            sch.clock([sch.adm_token(chain, cbin, 1, 0xFF00)])
            sch.idle_clocks(ADM_LAT)
            sch.clock(retires=[(chain, cbin)])
            sch.poke(chain, cbin, exp, trace)
            sch.clock([sch.adm_token(chain, cbin, energy, 0xFFFF)])
            sch.idle_clocks(ADM_LAT)
            sch.clock(retires=[(chain, cbin)])

    # Both chains in the same clock, each on its own half.
    for row in range(200):
        tokens = [sch.adm_token(chain, 40 + row % 8, log_energy(rng), rng.choice(LAMBDAS))
                  for chain in range(CHAINS)]
        sch.clock(tokens)
        sch.idle_clocks(ADM_LAT)
        sch.clock(retires=[(chain, 40 + row % 8) for chain in range(CHAINS)])

    # Exponent and trace of every bin through the table port.
    sch.clock(idle=True)
    sch.mode(0, 2, 7)
    for k in range(K_MAX):
        for word in range(3):
            sch.table((k << 10) | (1 << 6) | word)

    # A sweep hides every bin; admissions start again from zero.
    sch.clock(sweep=True)
    for k in [0, 1, 6, 81]:
        sch.table((k << 10) | (1 << 6) | 1)
    sch.clock(idle=False)
    for row in range(40):
        chain, cbin = row % 2, (row * 7) % CBIN_MAX
        sch.clock([sch.adm_token(chain, cbin, log_energy(rng), 0xFF00)])
        sch.idle_clocks(ADM_LAT)
        sch.clock(retires=[(chain, cbin)])
    sch.clock(idle=True)
    for k in range(0, K_MAX, 3):
        sch.table((k << 10) | (1 << 6) | 1)


def fill_rows(sch, rng, bins, writes_of, lam=0xFF00):
    """Admit the bins of both chains, issue their state writes as rows would, retire them."""
    sch.clock(idle=False)
    queue = [list(b) for b in bins]
    while any(queue):
        tokens = []
        for chain in range(CHAINS):
            if queue[chain]:
                cbin = queue[chain].pop(0)
                tokens.append(sch.adm_token(chain, cbin, log_energy(rng, D_W), lam))
        sch.clock(tokens)
    sch.idle_clocks(ADM_LAT)
    writes = writes_of()
    while writes:
        now = []
        used = set()
        for item in list(writes):
            key = (item[0], item[1])
            if key not in used:
                used.add(key)
                now.append(item)
                writes.remove(item)
        sch.clock(writes=now)
    queue = [list(b) for b in bins]
    while any(queue):
        sch.clock(retires=[(chain, queue[chain].pop(0)) for chain in range(CHAINS) if queue[chain]])


def random_dq(rng):
    d = rng.randrange(1 << D_W) >> rng.randint(0, D_W - 1)
    man = rng.randrange(1 << (PF_M_W - 1), 1 << PF_M_W) if d else 0
    return dq_word(d, man, rng.randint(-(1 << (PF_E_W - 1)), (1 << (PF_E_W - 1)) - 1))


def random_u(rng):
    top = 1 << (PART_W - 1)
    return u_word(rng.randrange(-top, top), rng.randrange(-top, top))


def case_banks(sch, rng):
    """Every address of every bank, sweep flags, and the fence after a soft reset."""
    st = sch.store
    all_bins = [list(range(CBIN_MAX)) for _ in range(CHAINS)]

    # Swept banks read as zero whatever the RAM holds.
    for addr in range(0, DEPTH_U, 5):
        tokens = []
        for pe in range(PES):
            tokens += sch.read_tokens(pe, addr=addr % DEPTH_D, uaddr=addr, ubin=addr % CBIN_MAX)
        sch.clock(tokens)

    def every_word():
        writes = []
        for pe in range(PES):
            for addr in range(DEPTH_D):
                writes.append(("d", pe, addr, random_dq(rng)))
            for addr in range(DEPTH_U):
                writes.append(("u", pe, addr, random_u(rng)))
        return writes

    fill_rows(sch, rng, all_bins, every_word)

    # Read every word back, all PEs at once.
    sch.clock(idle=True)
    for addr in range(DEPTH_U):
        tokens = []
        for pe in range(PES):
            daddr = addr if addr < DEPTH_D else None
            tokens += sch.read_tokens(pe, addr=daddr, uaddr=addr, ubin=rng.randrange(CBIN_MAX))
        sch.clock(tokens)

    # A write in the retire clock is seen by a read in the next clock.
    for chain, cbin in [(0, 5), (1, 17), (0, 63), (1, 0)]:
        pe = chain * CHAIN_PES + rng.randrange(CHAIN_PES)
        sch.clock([sch.adm_token(chain, cbin, 0, 0xFF00)], idle=False)
        sch.idle_clocks(ADM_LAT)
        sch.clock(writes=[("d", pe, 2 * cbin + 1, random_dq(rng)), ("u", pe, cbin * 9, random_u(rng))],
                  retires=[(chain, cbin)])
        sch.clock(sch.read_tokens(pe, addr=2 * cbin + 1, uaddr=cbin * 9, ubin=cbin))
        sch.clock(idle=True)

    # A sweep hides everything; a retired row uncovers only its own bin.
    sch.clock(sweep=True)
    chosen = [[3, 40], [8]]
    sch.clock(idle=False)
    fill_rows(sch, rng, chosen, lambda: [])
    sch.clock(idle=True)
    for addr in range(DEPTH_D):
        tokens = []
        for pe in range(PES):
            tokens += sch.read_tokens(pe, addr=addr, uaddr=addr * 5, ubin=addr >> 1)
        sch.clock(tokens)

    # After a soft reset, writes and retires are dropped until the array is idle.
    sch.clock(idle=False)
    fill_rows(sch, rng, [[12], [13]], lambda: [])
    sch.clock(clear=True)
    for step in range(30):
        pe = rng.randrange(PES)
        chain = pe // CHAIN_PES
        cbin = 12 + chain
        sch.clock(writes=[("d", pe, 2 * cbin, random_dq(rng)), ("u", pe, rng.randrange(DEPTH_U), random_u(rng))],
                  retires=[(chain, cbin)] if step % 7 == 6 else [])
    sch.clock(idle=True)
    sch.clock()
    sch.clock(idle=False)
    fill_rows(sch, rng, [[12], [13]], lambda: [])
    sch.clock(idle=True)
    for addr in range(DEPTH_D):
        tokens = []
        for pe in range(PES):
            tokens += sch.read_tokens(pe, addr=addr, uaddr=addr, ubin=addr >> 1)
        sch.clock(tokens)


MODES = [(2, 4), (5, 5), (11, 7), (16, 6), (3, 7), (8, 6), (16, 7)]


def case_table(sch, rng):
    """State table mapping for several modes, swept bins, and refused accesses."""
    st = sch.store
    gen = 0
    for n, k_log2 in MODES:
        gen ^= 1
        sch.mode(gen, n, k_log2)
        sch.clock(sweep=True)
        sch.set_gen(gen)
        sch.clock()
        half = (1 << k_log2) // 2
        bins = [list(range(half)) for _ in range(CHAINS)]

        def layout_words():
            writes = []
            for chain in range(CHAINS):
                for cbin in range(half):
                    for (j, i), (pe, bank, offset) in layout(n).items():
                        pe += chain * CHAIN_PES
                        if bank == "d":
                            writes.append(("d", pe, 2 * cbin + offset, random_dq(rng)))
                        elif cbin * (n - 1) + offset < DEPTH_U:
                            writes.append(("u", pe, cbin * (n - 1) + offset, random_u(rng)))
            return writes

        fill_rows(sch, rng, bins, layout_words)
        sch.clock(idle=True)

        # Every entry of a few bins, and random entries of the rest.
        for k in rng.sample(range(K_MAX), 1) + [(1 << k_log2) - 1]:
            for row in range(min(n + 1, 16)):
                for col in range(min(n + 1, 16)):
                    for word in range(4):
                        if word < 2 or col <= row:
                            sch.table((k << 10) | (row << 6) | (col << 2) | word)
        for _ in range(100):
            sch.table(rng.randrange(1 << 17))

        # Refused: writes, reads while the array is busy, reads that meet an array read.
        addr = (2 << 10) | (0 << 6) | (0 << 2)
        sch.table(addr, write=True)
        sch.clock(idle=False)
        sch.table(addr)
        sch.clock(idle=True)
        sch.table(addr, err=True, hold_reads=0)

    # A mode without training reads zero, even over bins whose flags are clear.
    sch.mode(gen, n, k_log2, train=False)
    sch.clock()
    for k in (0, 1, (1 << k_log2) - 1):
        for row in range(n):
            for col in range(n):
                for word in range(4):
                    sch.table((k << 10) | (row << 6) | (col << 2) | word)
    for _ in range(60):
        sch.table(rng.randrange(1 << 17))
    sch.clock(idle=False)
    sch.table(0)
    sch.clock(idle=True)

    # A sweep makes every entry read as swept.
    sch.mode(gen, n, k_log2)
    sch.clock(sweep=True)
    for _ in range(40):
        sch.table(rng.randrange(1 << 17))

    # Modes without training over the store's size, after their sweep.
    for n, k_log2 in ((16, 7), (11, 7), (4, 4)):
        gen ^= 1
        sch.mode(gen, n, k_log2, train=False)
        sch.clock(sweep=True)
        sch.set_gen(gen)
        sch.clock()
        for _ in range(60):
            sch.table(rng.randrange(1 << 17))


CASES = {"adm": case_adm, "banks": case_banks, "table": case_table}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    sch = Schedule(rng)
    sch.idle_clocks(4)
    CASES[args.case](sch, rng)
    sch.idle_clocks(20)
    with open(os.path.join(args.out, "cmd.txt"), "w") as handle:
        handle.write("\n".join(sch.lines) + "\n")
    print(f"{len(sch.lines)} lines, {sch.stats}")


if __name__ == "__main__":
    main()
