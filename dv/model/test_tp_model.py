# Trigger-primitive model self-checks

import os
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gr_tp_model  # noqa: E402
import test_model  # noqa: E402
from gr_stim import Scenario  # noqa: E402
from gr_tp_model import IDLE_WORD, compress, decompress, leading_edge_tags  # noqa: E402


def run_scenario(scenario):
    model = test_model.run_scenario(scenario)
    model.tp.finish(model, 0, model.last_bunch)
    return model


def enabled_scenario(latency):
    scenario = Scenario("tp", "test_tp_model.py", 1)
    scenario.cursor = scenario.prologue([])
    stop = scenario.writer.write(scenario.cursor, "TP_CTRL", 1 | latency << 8)
    resync = stop + 200
    scenario.writer.command(resync, "RESYNC")
    return scenario, resync


class CompressionTest(unittest.TestCase):
    def test_table(self):
        print("test: 4E3M codes of the table in the specification")
        table = {0: 0x00, 7: 0x07, 8: 0x08, 15: 0x0F, 16: 0x10, 17: 0x10, 31: 0x17, 32: 0x18, 1023: 0x3F,
                 1024: 0x40, 8191: 0x57, 8192: 0x58, 16383: 0x5F}
        for value, code in table.items():
            self.assertEqual(compress(value), code, value)
        self.assertEqual(decompress(0x17), 30)
        self.assertEqual(decompress(0x5F), 15360)

    def test_idle_word_unreachable(self):
        print("test: no sum reaches exponent 12, so no word equals the idle word")
        self.assertTrue(all(compress(value) >> 3 <= 11 for value in range(16384)))
        self.assertEqual(IDLE_WORD & 0x7F, 0x7F)


class TagTest(unittest.TestCase):
    def test_leading_edges(self):
        print("test: a leading edge within one core period of a bunch edge, on either side, may take either bunch")
        self.assertEqual(leading_edge_tags(100 + 3.3, 100 + 5.9), [4])
        self.assertEqual(leading_edge_tags(100 + 19.4, 100 + 21.9), [4])
        self.assertEqual(leading_edge_tags(100 + 22.5, 100 + 25.1), [4, 5])
        self.assertEqual(leading_edge_tags(100 + 1.3, 100 + 3.9), [4, 3])
        self.assertEqual(leading_edge_tags(100 + 2.7, 100 + 5.3), [4, 3])

    def test_edge_after_bunch_edge(self):
        print("test: a leading edge just after a bunch edge ties the words of that bunch and the one before")
        scenario, resync = enabled_scenario(40)
        bunch = resync + 100
        scenario.writer.tot(bunch, 3, 0.0, 6)
        scenario.writer.end(bunch + 300, 10)
        model = run_scenario(scenario)
        before = model.tp.lines[bunch - 1 + 40]
        after = model.tp.lines[bunch + 40]
        self.assertEqual((before[0], after[0]), (bunch - 1, bunch))
        self.assertEqual(before[2], after[2])
        self.assertEqual(model.tp.groups[before[2]].kind, "same")
        self.assertEqual([word & 0x7F for word in before[1]], [0, 6])
        self.assertEqual([word & 0x7F for word in after[1]], [6, 0])
        self.assertEqual(model.tp.totals["tag_after_edge"], 1)


class LinkTest(unittest.TestCase):
    def test_start_and_clamp(self):
        print("test: a start sends L + 2 idle words, with L clamped to 38")
        scenario, resync = enabled_scenario(0)
        scenario.writer.end(resync + 300, 10)
        model = run_scenario(scenario)
        first = min(model.tp.lines)
        start = resync + gr_tp_model.CTRL_DELAY
        self.assertEqual(first, start + 38 + 2)
        self.assertEqual(model.tp.lines[first][0], start + 2)

    def test_latency_growth(self):
        print("test: a longer latency sends uncounted error words instead of repeating bunches")
        scenario, resync = enabled_scenario(40)
        scenario.cursor = resync + 500
        stop = scenario.writer.write(scenario.cursor, "TP_CTRL", 1 | 50 << 8)
        scenario.writer.command(stop + 200, "RESYNC")
        scenario.writer.end(stop + 600, 10)
        model = run_scenario(scenario)
        self.assertEqual(model.tp.totals["repeat_errors"], 10)


class LossTest(unittest.TestCase):
    def test_busy_cell_loses(self):
        print("test: three closures of every channel of a cell within five cycles lose 11 to 16")
        scenario, resync = enabled_scenario(40)
        bunch = resync + 100
        for channel in range(16):
            scenario.writer.tot(bunch, channel, 2.0, 1, 1, 3)
        scenario.writer.tot(bunch + 40, 5, 1.7, 1, 1, 4)
        scenario.writer.end(bunch + 300, 10)
        model = run_scenario(scenario)
        self.assertEqual((model.tp.totals["lost_low"], model.tp.totals["lost_high"]), (11, 16))
        described, words, _group = model.tp.lines[bunch + 40]
        self.assertEqual(described, bunch)
        self.assertTrue(all(word >> 31 for word in words))


if __name__ == "__main__":
    unittest.main()
