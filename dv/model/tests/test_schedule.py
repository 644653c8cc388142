import random

import pytest

from fslmodel import construct, construct_raw
from fslmodel import schedule as sch

F, P, C, M, Q = sch.FROZEN, sch.PAYLOAD, sch.CRC, sch.CRC_MASKED, sch.PC

CONFIGS = [
    ("DCI", 12, 108), ("DCI", 40, 216), ("DCI", 64, 432), ("DCI", 100, 216),
    ("DCI", 136, 864), ("DCI", 140, 864), ("DCI", 57, 1728), ("BCH", 32, 864),
    ("UCI", 12, 60), ("UCI", 16, 36), ("UCI", 19, 400), ("UCI", 100, 160),
    ("UCI", 100, 300), ("UCI", 100, 1200), ("UCI", 50, 255), ("UCI", 50, 256),
    ("UCI", 50, 257), ("UCI", 180, 1500), ("UCI", 189, 1500), ("UCI", 187, 1024),
]


def raw_leafmap(types):
    ordinal = 0
    leafmap = []
    for ltype in types:
        if ltype == F or ltype == Q:
            leafmap.append((ltype, 0))
        else:
            leafmap.append((ltype, ordinal))
            ordinal += 1
    return leafmap


def shape(program):
    return [(sch.OP_NAMES[i.op], i.stage, i.leaf) for i in program]


def leafmaps():
    maps = [construct(*config).leafmap for config in CONFIGS]
    rng = random.Random(3)
    for _ in range(40):
        n = rng.randint(1, 8)
        size = 1 << n
        frozen = set(rng.sample(range(size), rng.randint(0, size - 1)))
        if size - len(frozen) <= 200:
            maps.append(construct_raw(size, frozen).leafmap)
    return maps


def test_worked_example_schedule():
    leafmap = construct_raw(8, {0, 1, 2, 4}).leafmap
    program = sch.decompose(leafmap)
    assert shape(program) == [("F", 3, 0), ("REP", 2, 0), ("G", 3, 0), ("SPC", 2, 4),
                              ("C", 3, 0), ("END", 0, 0)]
    # F(3) 3, REP(2) 2+4+2, G(3) 3, SPC(2) 3+12+2, C(3) 1, plus the start cycle
    assert [sch.cost(i, 3) for i in program] == [3, 8, 3, 17, 1, 0]
    assert sch.t_core(program, 3) == 33
    assert sch.t_out(4) == 7


@pytest.mark.parametrize("types,expected", [
    ([F, P], [("REP", 1, 0), ("END", 0, 0)]),
    ([P, P], [("R1", 1, 0), ("END", 0, 0)]),
    ([F, F], [("R0", 1, 0), ("END", 0, 0)]),
    ([P, F], [("F", 1, 0), ("LEAF", 0, 0), ("G", 1, 0), ("R0", 0, 1), ("C", 1, 0),
              ("END", 0, 0)]),
    ([F, P, P, P], [("SPC", 2, 0), ("END", 0, 0)]),
    ([F, F, F, P], [("REP", 2, 0), ("END", 0, 0)]),
    ([F, F, P, P], [("F", 2, 0), ("R0", 1, 0), ("G", 2, 0), ("R1", 1, 2), ("C", 2, 0),
                    ("END", 0, 0)]),
    ([F, P, P, C], [("F", 2, 0), ("REP", 1, 0), ("G", 2, 0), ("F", 1, 2), ("LEAF", 0, 2),
                    ("G", 1, 2), ("LEAF", 0, 3), ("C", 1, 2), ("C", 2, 0), ("END", 0, 0)]),
    ([F, Q, P, P], [("F", 2, 0), ("F", 1, 0), ("R0", 0, 0), ("G", 1, 0), ("PC", 0, 1),
                    ("C", 1, 0), ("G", 2, 0), ("R1", 1, 2), ("C", 2, 0), ("END", 0, 0)]),
    ([F, M, P, P], [("F", 2, 0), ("F", 1, 0), ("R0", 0, 0), ("G", 1, 0), ("LEAF", 0, 1),
                    ("C", 1, 0), ("G", 2, 0), ("R1", 1, 2), ("C", 2, 0), ("END", 0, 0)]),
])
def test_decomposition_rules(types, expected):
    assert shape(sch.decompose(raw_leafmap(types))) == expected


def test_large_frozen_node_splits_above_stage_six():
    program = sch.decompose(raw_leafmap([F] * 128 + [P] * 128))
    assert shape(program)[:5] == [("F", 8, 0), ("F", 7, 0), ("R0", 6, 0), ("G", 7, 0),
                                  ("R0", 6, 64)]
    assert ("R1", 6, 128) in shape(program)
    assert all(i.stage <= sch.NODE_LOG_MAX for i in program
               if i.op in (sch.OP_R0, sch.OP_REP, sch.OP_R1, sch.OP_SPC))


MAPS = leafmaps()


@pytest.mark.parametrize("index", range(len(MAPS)))
def test_schedule_properties(index):
    leafmap = MAPS[index]
    size = len(leafmap)
    n = size.bit_length() - 1
    program = sch.decompose(leafmap)

    assert program[-1].op == sch.OP_END
    assert sum(1 for i in program if i.op == sch.OP_END) == 1
    assert sch.covered_leaves(program) == list(range(size))

    # F, G and C of one node come in that order with one subtree between them
    open_nodes = []
    for instr in program[:-1]:
        if instr.op == sch.OP_F:
            open_nodes.append([instr.stage, instr.leaf, "F"])
        elif instr.op == sch.OP_G:
            assert open_nodes[-1] == [instr.stage, instr.leaf, "F"]
            open_nodes[-1][2] = "G"
        elif instr.op == sch.OP_C:
            assert open_nodes.pop() == [instr.stage, instr.leaf, "G"]
    assert not open_nodes

    for instr in program[:-1]:
        types = [leafmap[t][0] for t in sch.node_leaves(instr)]
        assert instr.leaf % (1 << instr.stage) == 0
        if instr.op == sch.OP_R0:
            assert set(types) == {F} and instr.stage <= 6
        elif instr.op == sch.OP_R1:
            assert set(types) == {P} and instr.stage <= 6
        elif instr.op == sch.OP_REP:
            assert types[-1] == P and set(types[:-1]) <= {F} and instr.stage <= 6
        elif instr.op == sch.OP_SPC:
            assert types[0] == F and set(types[1:]) == {P} and 2 <= instr.stage <= 6
        elif instr.op == sch.OP_LEAF:
            assert instr.stage == 0 and types[0] in (P, C, M)
            assert (instr.ltype, instr.cidx) == leafmap[instr.leaf]
        elif instr.op == sch.OP_PC:
            assert instr.stage == 0 and types[0] == Q and instr.ltype == Q

    # every info leaf outside PC is one list split
    assert sum(sch.split_count(i) for i in program) == sch.info_count(leafmap)

    costs = [sch.cost(i, n) for i in program]
    assert sch.t_core(program, n) == 1 + sum(costs)
    assert all(c > 0 for c in costs[:-1]) and costs[-1] == 0


def test_cost_table():
    n = 10
    assert sch.cost(sch.Instr(sch.OP_F, 10, 0, 0, 0), n) == 2 + 8
    assert sch.cost(sch.Instr(sch.OP_G, 9, 0, 0, 0), n) == 2 + 3 * 4
    assert sch.cost(sch.Instr(sch.OP_F, 7, 0, 0, 0), n) == 2 + 3
    assert sch.cost(sch.Instr(sch.OP_G, 6, 0, 0, 0), n) == 2
    assert sch.cost(sch.Instr(sch.OP_F, 5, 0, 0, 0), 5) == 3
    assert sch.cost(sch.Instr(sch.OP_C, 9, 0, 0, 0), n) == 1
    assert sch.cost(sch.Instr(sch.OP_R0, 6, 0, 0, 0), n) == 3
    assert sch.cost(sch.Instr(sch.OP_PC, 0, 5, 4, 0), n) == 3
    assert sch.cost(sch.Instr(sch.OP_LEAF, 0, 5, 1, 3), n) == 5
    assert sch.cost(sch.Instr(sch.OP_REP, 6, 0, 0, 0), n) == 2 + 4 + 9
    assert sch.cost(sch.Instr(sch.OP_R1, 6, 0, 0, 0), n) == 1 + 256 + 9
    assert sch.cost(sch.Instr(sch.OP_SPC, 6, 0, 0, 0), n) == 3 + 252 + 9
    assert sch.cost(sch.Instr(sch.OP_R1, 1, 0, 0, 0), n) == 1 + 8 + 2
    assert sch.cost(sch.Instr(sch.OP_END, 0, 0, 0, 0), n) == 0
    assert [sch.t_out(k) for k in (1, 8, 9, 160, 200)] == [7, 7, 8, 26, 31]


def test_instruction_word_layout():
    word = sch.encode_word(sch.Instr(sch.OP_LEAF, 0, 0x3FF, sch.CRC, 0xAB))
    assert word == 7 | (0x3FF << 8) | (2 << 18) | (0xAB << 21)
    assert sch.decode_word(word) == sch.Instr(sch.OP_LEAF, 0, 0x3FF, sch.CRC, 0xAB)
    assert sch.encode_word(sch.Instr(sch.OP_F, 9, 256, 0, 0)) == 0 | (9 << 4) | (256 << 8)
    assert sch.encode_word(sch.Instr(sch.OP_PC, 0, 17, sch.PC, 0)) == 8 | (17 << 8) | (4 << 18)
    assert sch.encode_word(sch.Instr(sch.OP_END, 0, 0, 0, 0)) == 0xF
    assert sch.leafmap_word((sch.CRC_MASKED, 0x9C)) == 0x39C
    for leafmap in MAPS[:len(CONFIGS)]:
        for instr in sch.decompose(leafmap):
            word = sch.encode_word(instr)
            assert word >> 29 == 0
            assert sch.decode_word(word) == instr
