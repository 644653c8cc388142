from collections import namedtuple

OP_F = 0
OP_G = 1
OP_C = 2
OP_R0 = 3
OP_REP = 4
OP_R1 = 5
OP_SPC = 6
OP_LEAF = 7
OP_PC = 8
OP_END = 15

OP_NAMES = {
    OP_F: "F",
    OP_G: "G",
    OP_C: "C",
    OP_R0: "R0",
    OP_REP: "REP",
    OP_R1: "R1",
    OP_SPC: "SPC",
    OP_LEAF: "LEAF",
    OP_PC: "PC",
    OP_END: "END",
}

FROZEN = 0
PAYLOAD = 1
CRC = 2
CRC_MASKED = 3
PC = 4

INFO_TYPES = (PAYLOAD, CRC, CRC_MASKED)

NODE_LOG_MAX = 6
SRAM_STAGE_LOG = 7
PE_COUNT = 64
FOLD_LEAVES = 8

COST_INIT = 1
COST_FG_FIXED = 2
COST_SRAM_BEAT = 3
COST_C = 1
COST_R0 = 3
COST_PC = 3
COST_SPLIT = 4
COST_LEAF_PRE = 1
COST_REP_PRE = 2
COST_R1_PRE = 1
COST_SPC_PRE = 3
COST_FOLD_FIXED = 1
T_OUT_FIXED = 6
T_OUT_BITS_PER_CYCLE = 8

Instr = namedtuple("Instr", "op stage leaf ltype cidx")


def _classify(types):
    if all(t == FROZEN for t in types):
        return "frozen"
    if any(t in (CRC, CRC_MASKED, PC) for t in types):
        return "mixed"
    if all(t == PAYLOAD for t in types):
        return "rate1"
    if types[-1] == PAYLOAD and all(t == FROZEN for t in types[:-1]):
        return "rep"
    if types[0] == FROZEN and all(t == PAYLOAD for t in types[1:]):
        return "spc"
    return "mixed"


def decompose(leafmap):
    size = len(leafmap)
    n = size.bit_length() - 1
    if size != 1 << n:
        raise ValueError("leaf map length %d is not a power of two" % size)
    types = [entry[0] for entry in leafmap]
    program = []

    def visit(stage, first):
        width = 1 << stage
        node = types[first:first + width]
        kind = _classify(node) if stage <= NODE_LOG_MAX else "mixed"

        # checks run in the order the construction unit uses
        if stage <= NODE_LOG_MAX and kind == "frozen":
            program.append(Instr(OP_R0, stage, first, 0, 0))
            return
        if stage == 0:
            ltype, cidx = leafmap[first]
            if ltype == PC:
                program.append(Instr(OP_PC, 0, first, PC, 0))
            else:
                program.append(Instr(OP_LEAF, 0, first, ltype, cidx))
            return
        if kind == "rate1":
            program.append(Instr(OP_R1, stage, first, 0, 0))
            return
        if kind == "rep":
            program.append(Instr(OP_REP, stage, first, 0, 0))
            return
        if kind == "spc" and stage >= 2:
            program.append(Instr(OP_SPC, stage, first, 0, 0))
            return

        half = width >> 1
        program.append(Instr(OP_F, stage, first, 0, 0))
        visit(stage - 1, first)
        program.append(Instr(OP_G, stage, first, 0, 0))
        visit(stage - 1, first + half)
        program.append(Instr(OP_C, stage, first, 0, 0))

    visit(n, 0)
    program.append(Instr(OP_END, 0, 0, 0, 0))
    return program


def encode_word(instr):
    if instr.op == OP_END:
        return OP_END
    ltype = instr.ltype if instr.op in (OP_LEAF, OP_PC) else 0
    cidx = instr.cidx if instr.op == OP_LEAF else 0
    return (
        (instr.op & 0xF)
        | ((instr.stage & 0xF) << 4)
        | ((instr.leaf & 0x3FF) << 8)
        | ((ltype & 0x7) << 18)
        | ((cidx & 0xFF) << 21)
    )


def decode_word(word):
    return Instr(
        word & 0xF,
        (word >> 4) & 0xF,
        (word >> 8) & 0x3FF,
        (word >> 18) & 0x7,
        (word >> 21) & 0xFF,
    )


def beats(stage):
    return max(1, (1 << (stage - 1)) // PE_COUNT) if stage > 0 else 1


def fold_cost(stage):
    return COST_FOLD_FIXED + -(-(1 << stage) // FOLD_LEAVES)


def cost(instr, n):
    op = instr.op
    s = instr.stage
    if op in (OP_F, OP_G):
        if s == n:
            return COST_FG_FIXED + beats(s)
        if s >= SRAM_STAGE_LOG:
            return COST_FG_FIXED + COST_SRAM_BEAT * beats(s)
        return COST_FG_FIXED
    if op == OP_C:
        return COST_C
    if op == OP_R0:
        return COST_R0
    if op == OP_PC:
        return COST_PC
    if op == OP_LEAF:
        return COST_LEAF_PRE + COST_SPLIT
    if op == OP_REP:
        return COST_REP_PRE + COST_SPLIT + fold_cost(s)
    if op == OP_R1:
        return COST_R1_PRE + COST_SPLIT * (1 << s) + fold_cost(s)
    if op == OP_SPC:
        return COST_SPC_PRE + COST_SPLIT * ((1 << s) - 1) + fold_cost(s)
    if op == OP_END:
        return 0
    raise ValueError("unknown op %d" % op)


def t_core(program, n):
    return COST_INIT + sum(cost(instr, n) for instr in program)


def info_count(leafmap):
    return sum(1 for entry in leafmap if entry[0] in INFO_TYPES)


def t_out(k):
    return T_OUT_FIXED + -(-k // T_OUT_BITS_PER_CYCLE)


def node_leaves(instr):
    if instr.op == OP_END:
        return range(0)
    return range(instr.leaf, instr.leaf + (1 << instr.stage))


def covered_leaves(program):
    """Leaf indices decided by the program's node instructions, in decision order."""
    order = []
    for instr in program:
        if instr.op in (OP_R0, OP_REP, OP_R1, OP_SPC, OP_LEAF, OP_PC):
            order.extend(node_leaves(instr))
    return order


def split_count(instr):
    if instr.op in (OP_LEAF, OP_REP):
        return 1
    if instr.op == OP_R1:
        return 1 << instr.stage
    if instr.op == OP_SPC:
        return (1 << instr.stage) - 1
    return 0


def format_instr(instr):
    text = "%-4s s=%d b=%d" % (OP_NAMES.get(instr.op, "?"), instr.stage, instr.leaf)
    if instr.op in (OP_LEAF, OP_PC):
        text += " t=%d c=%d" % (instr.ltype, instr.cidx)
    return text


def leafmap_word(entry):
    ltype, cidx = entry
    return ((ltype & 0x7) << 8) | (cidx & 0xFF)
