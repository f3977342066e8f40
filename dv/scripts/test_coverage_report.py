#!/usr/bin/env python3
"""Unit grouping and waivers of the coverage report in dv/run_tests.py."""

import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT


class UnitsOfTree(unittest.TestCase):
    def setUp(self):
        self.groups = run_tests.rtl_units(os.path.join(ROOT, "rtl"))

    def test_every_file_has_a_group(self):
        other = [name for name, group in self.groups.items() if group == "other"]
        self.assertEqual(other, [])

    def test_every_unit_has_its_tops(self):
        for unit, tops in run_tests.UNITS:
            for top in tops:
                self.assertEqual(self.groups[os.path.join("rtl", top + ".v")], unit)

    def test_submodules(self):
        expected = {
            "cj_axg_cut.v": "axc",
            "cj_crc16_d8.v": "hdlc",
            "cj_ram_dpm.v": "hdlc",
            "cj_sync.v": "reg",
            "cj_prs_arb.v": "prs",
            "cj_sch_fmt.v": "sch",
            "cj_pob_wr_close.v": "pob",
        }
        for base, unit in expected.items():
            self.assertEqual(self.groups[os.path.join("rtl", base)], unit, base)

    def test_shared_and_top(self):
        # CRC-32 sits in the fast C&M bridge and in the scheduler port engine,
        # and the reset synchronizer in cj_roe_top, not in the register unit
        self.assertEqual(self.groups["rtl/cj_crc32_d64.v"], "shared")
        self.assertEqual(self.groups["rtl/include/cj_crc32_rows.vh"], "shared")
        self.assertEqual(self.groups["rtl/cj_fifo.v"], "shared")
        self.assertEqual(self.groups["rtl/cj_rst_sync.v"], "top")
        self.assertEqual(self.groups["rtl/cj_link.v"], "top")


class UnitsOfSmallTree(unittest.TestCase):
    SOURCES = {
        "cj_trk.v": "module cj_trk;\n  cj_leaf u_leaf ();\n  // cj_sch u_not_here ();\nendmodule\n",
        "cj_reg.v": "module cj_reg;\n  cj_sync #(\n      .W(1)\n  ) u_sync ();\n"
                    "  cj_leaf u_leaf ();\nendmodule\n",
        "cj_sch.v": "module cj_sch;\n`include \"cj_rows.vh\"\nendmodule\n",
        "cj_leaf.v": "module cj_leaf;\nendmodule\n",
        "cj_sync.v": "module cj_sync;\nendmodule\n",
        "cj_link.v": "module cj_link;\n  cj_trk u_trk ();\nendmodule\n",
        "cj_roe_top.v": "module cj_roe_top;\n  cj_link u_link ();\n  cj_reg u_reg ();\n"
                        "  cj_sch u_sch ();\n  cj_glue u_glue ();\nendmodule\n",
        "cj_glue.v": "module cj_glue;\nendmodule\n",
        "cj_spare.v": "module cj_spare;\nendmodule\n",
        "include/cj_rows.vh": "function f;\nendfunction\n",
    }

    def test_groups(self):
        with tempfile.TemporaryDirectory() as folder:
            os.mkdir(os.path.join(folder, "include"))
            for name, text in self.SOURCES.items():
                with open(os.path.join(folder, name), "w") as handle:
                    handle.write(text)
            groups = run_tests.rtl_units(folder)
        self.assertEqual(groups, {
            "rtl/cj_trk.v": "trk",
            "rtl/cj_reg.v": "reg",
            "rtl/cj_sch.v": "sch",
            "rtl/cj_leaf.v": "shared",
            "rtl/cj_sync.v": "reg",
            "rtl/cj_link.v": "top",
            "rtl/cj_roe_top.v": "top",
            "rtl/cj_glue.v": "top",
            "rtl/cj_spare.v": "other",
            "rtl/include/cj_rows.vh": "sch",
        })


class Waivers(unittest.TestCase):
    FILES = {
        "rtl/cj_a.v": {"lines": {10: 1, 11: 0, 12: 3}, "branches": {(10, "0", "0"): 1}},
        "rtl/cj_b.v": {"lines": {5: 0, 6: 0}, "branches": {(5, "0", "0"): 0}},
    }

    def test_file_waiver_drops_a_file_with_data(self):
        rows = run_tests.file_rows(self.FILES, {"rtl/cj_b.v": {"*"}}, {}, ["rtl/cj_a.v"])
        self.assertEqual(rows, [("rtl/cj_a.v", "other", 2, 3, 1, 1)])

    def test_line_waiver(self):
        rows = run_tests.file_rows(self.FILES, {"rtl/cj_a.v": {11}},
                                   {"rtl/cj_a.v": "trk"}, [])
        self.assertEqual(rows[0], ("rtl/cj_a.v", "trk", 2, 2, 1, 1))

    def test_file_without_data(self):
        rows = run_tests.file_rows({}, {}, {"rtl/cj_c.v": "pob"}, ["rtl/cj_c.v"])
        self.assertEqual(rows, [("rtl/cj_c.v", "pob", None, None, None, None)])


def point(fields, count):
    return "C '" + "".join(f"\x01{k}\x02{v}" for k, v in fields) + f"' {count}\n"


class Branches(unittest.TestCase):
    def test_points_of_two_specializations(self):
        lines = ["# SystemC::Coverage-3\n"]
        for page, count in (("cj_x", 3), ("cj_x__L1", 0)):
            for kind, span, hits in (("if", "56-62", count), ("else", "63-69", 7)):
                lines.append(point([("f", "rtl/cj_x.v"), ("l", "56"), ("t", "branch"),
                                    ("page", "v_branch/" + page), ("o", kind), ("S", span),
                                    ("h", "tb.u_" + page)], hits))
            lines.append(point([("f", "rtl/cj_x.v"), ("l", "55"), ("t", "line"),
                                ("page", "v_line/" + page), ("o", "block"), ("S", "55-70")], 9))
            lines.append(point([("f", "rtl/cj_x.v"), ("l", "80"), ("t", "line"),
                                ("page", "v_line/" + page), ("o", "case"), ("S", "80")], 0))
        lines.append(point([("f", "dv/tb/tb.sv"), ("l", "5"), ("t", "branch"),
                            ("page", "v_branch/tb"), ("o", "if")], 1))
        with tempfile.NamedTemporaryFile("w", suffix=".dat", delete=False) as handle:
            handle.writelines(lines)
        try:
            branches = run_tests.read_branches(handle.name)
        finally:
            os.remove(handle.name)
        self.assertEqual(branches, {"rtl/cj_x.v": {(56, "if"): 3, (56, "else"): 14,
                                                   (80, "case"): 0}})


if __name__ == "__main__":
    unittest.main()
