import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.vc3_tables import (  # noqa: E402
    ENABLE, TBL_GROUP, TBL_TUG3, TBL_VC12_XC, TRIB_DS3, TRIB_E3, GroupTables, e1_word, group_address, group_word,
    tug3_word,
)


def free(tables, t):
    for e in range(21 * t, 21 * t + 21):
        for side in range(3):
            assert tables.write(TBL_VC12_XC, 4 * e + side, e1_word(e, False))


def test_reset_identity():
    tables = GroupTables(1)
    assert tables.read(TBL_VC12_XC, 4 * 40) == ENABLE | (2 << 5) | (7 << 2) | 2
    assert tables.read(TBL_VC12_XC, 4 * 40 + 3) == ENABLE | 40
    assert tables.read(TBL_GROUP, 2) == 0 and tables.read(TBL_TUG3, 2) == 0
    assert tables.read(TBL_GROUP, 3) is None and tables.read(TBL_VC12_XC, 4 * 63) is None


def test_structure_follows_references():
    tables = GroupTables(1)
    assert not tables.write(TBL_TUG3, 1, tug3_word(b=True))
    free(tables, 1)
    assert tables.write(TBL_VC12_XC, 4 * 5 + 2, e1_word(22))
    assert not tables.write(TBL_TUG3, 1, tug3_word(b=True))
    assert tables.write(TBL_TUG3, 1, tug3_word(True, True))
    assert not tables.write(TBL_VC12_XC, 4 * 5 + 1, e1_word(22))
    a1 = group_address(0, 1)
    assert tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a1, a1))
    assert not tables.write(TBL_TUG3, 1, tug3_word(True))
    assert tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a1))
    assert tables.write(TBL_TUG3, 1, tug3_word(True))


def test_groups_on_one_tug3():
    tables = GroupTables(1)
    free(tables, 0)
    assert tables.write(TBL_TUG3, 0, tug3_word(True, True, True))
    a0 = group_address(0, 0)
    assert tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a0, a0))
    assert tables.write(TBL_GROUP, 1, group_word(TRIB_DS3, a0, a0))
    assert not tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a0))
    assert tables.write(TBL_GROUP, 2, group_word(TRIB_DS3, a=a0))
    assert not tables.write(TBL_GROUP, 0, group_word(TRIB_E3, a=a0))
    assert tables.write(TBL_GROUP, 0, group_word(TRIB_E3, b=a0))
    assert not tables.write(TBL_GROUP, 0, group_word(TRIB_E3, b=group_address(1, 0, False)))
    assert not tables.write(TBL_GROUP, 0, group_word(3))
    assert not tables.write(TBL_TUG3, 0, 8)


def test_commit_copies_the_shadow():
    tables = GroupTables(1)
    free(tables, 2)
    assert tables.write(TBL_TUG3, 2, tug3_word(True))
    assert tables.active[2][2] == 0
    tables.commit()
    assert tables.active[2][2] == 1
    tables.reset()
    assert tables.read(TBL_TUG3, 2) == 0 and tables.active[2][2] == 0
