# Interpolator model self-checks

import os
import random
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gr_fine_model  # noqa: E402
from gen_fine_cases import BAD_PATTERN, FALL_BUBBLES, RISE_BUBBLES, TAP_OFFSET_PS, draw_tap_offsets  # noqa: E402
from gr_fine_model import (  # noqa: E402
    CORE_PS,
    GUARD,
    NO_STAMP,
    STAMP_MAX,
    STAMP_MIN,
    TAPS,
    Clocks,
    FineError,
    choose_count,
    clean_taps,
    decode_taps,
    dll_taps,
    extend_count,
    flipped_taps,
    gray,
    gray_to_binary,
    signed_stamp,
)
from gr_model import FLAG, run_model  # noqa: E402
from gr_stim import Scenario  # noqa: E402

UNIT_PS = CORE_PS / TAPS


def model_of(scenario):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.stim")
        scenario.writer.save(path)
        ideal, _estimate, _comparison = run_model(path)
    return ideal


def fine_scenario(skew=500, dll=0, core_phase=1000, settings=()):
    scenario = Scenario("fine", "test_fine_model.py", 1, resolution=8)
    scenario.writer.clocks(core_phase, dll, skew)
    base = [("LATENCY", 10), ("RESOLUTION", 8), ("FINE_CTRL", 1)]
    scenario.cursor = scenario.prologue(base + list(settings))
    return scenario


def hit(scenario, bunch, channel, offset_ps, width_ps=2000, flips=0):
    scenario.writer.pulse(bunch, channel, offset_ps / 1000, width_ps / 1000, flips)
    scenario.writer.amem(bunch, channel, 1000, 1000)
    scenario.last_activity = max(scenario.last_activity, bunch)


def channel_fields(event):
    return {(bunch, channel): options for bunch, channel, hit_bit, options, _word in event.fine_items if hit_bit}


class TapTest(unittest.TestCase):
    def test_clean_patterns(self):
        print("test: the clean patterns of the specification and their phases")
        table = {0: 0xFFFE0001, 1: 0xFFFC0003, 15: 0x0000FFFF, 16: 0x0001FFFE, 31: 0xFFFF0000}
        for phase, taps in table.items():
            self.assertEqual(clean_taps(phase), taps, phase)
        for phase in range(TAPS):
            self.assertEqual(decode_taps(clean_taps(phase)), phase)

    def test_bubbles(self):
        print("test: one bubble next to each transition moves the phase by at most one unit")
        moves = {1 << 31: -1, 1 << 2: 1, 1 << 30: 0, 1 << 3: 0}
        for phase in range(TAPS):
            for fall in FALL_BUBBLES:
                for rise in (0,) + RISE_BUBBLES:
                    decoded = decode_taps(flipped_taps(phase, fall | rise))
                    self.assertEqual(decoded, (phase + moves[fall]) % TAPS, (phase, fall, rise))

    def test_invalid_patterns(self):
        print("test: patterns with no valid transition are discarded")
        for phase in range(TAPS):
            self.assertIsNone(decode_taps(flipped_taps(phase, BAD_PATTERN)))
        for taps in (0, 0xFFFFFFFF, 0x55555555, 0x0000000F, 0x00FF00FF):
            self.assertIsNone(decode_taps(taps), hex(taps))


class DllTest(unittest.TestCase):
    def test_equal_taps(self):
        print("test: a DLL of equal taps gives the clean pattern of each phase")
        for since in range(0, CORE_PS, 7):
            self.assertEqual(dll_taps(since, CORE_PS, (0,) * TAPS), clean_taps(TAPS * since // CORE_PS), since)

    def test_unequal_taps(self):
        print("test: taps up to one unit apart move the time by one unit, two with a bubble, and stay valid")
        rng = random.Random(5)
        worst = [0, 0]
        for draw in range(24):
            offsets = draw_tap_offsets(rng)
            if draw < 2:
                offsets = [0] + [TAP_OFFSET_PS if draw else -TAP_OFFSET_PS] * (TAPS - 1)
            clocks = Clocks(core_phase_ps=555, dll_phase_ps=rng.randint(-480, 480), tap_offsets=offsets)
            clocks.check()
            for _ in range(300):
                time = rng.randint(0, 3_000_000)
                if (time - clocks.core_phase_ps) % (CORE_PS // 2) == 0:
                    continue
                exact = clocks.units(time)
                for flips in (0,) + FALL_BUBBLES + tuple(fall | rise for fall in FALL_BUBBLES for rise in RISE_BUBBLES):
                    value = clocks.read_time(time, flips)
                    self.assertIsNotNone(value, (offsets, time, flips))
                    spread = abs(value - exact)
                    self.assertLessEqual(spread, 2 if flips else 1, (offsets, time, flips))
                    worst[bool(flips)] = max(worst[bool(flips)], spread)
                self.assertIsNone(clocks.read_time(time, BAD_PATTERN))
        self.assertEqual(worst, [1, 2])

    def test_tap_limits(self):
        print("test: taps one unit or more from their place, out of order, or tap 0 moved are refused")
        limit = CORE_PS // TAPS + 1
        for offsets in ([0, limit] + [0] * 30, [0] * 31 + [-limit], [0, 80, -10] + [0] * 29, [5] + [0] * 31,
                        [0] * 31):
            with self.assertRaises(FineError, msg=offsets):
                Clocks(tap_offsets=offsets).check()
        Clocks(tap_offsets=[0] + [TAP_OFFSET_PS] * 31).check()


class CountTest(unittest.TestCase):
    def test_gray(self):
        print("test: Gray codes of the 9-bit count")
        for value in range(512):
            self.assertEqual(gray_to_binary(gray(value)), value)
            self.assertEqual(bin(gray(value) ^ gray((value + 1) % 512)).count("1"), 1)

    def test_count_choice(self):
        print("test: the rise count in the middle half, the fall count near the rising edge")
        rise, fall = gray(100), gray(99)
        for phase in range(8, 24):
            self.assertEqual(choose_count(phase, rise, gray(7)), 100)
        for phase in range(24, 32):
            self.assertEqual(choose_count(phase, gray(7), fall), 99)
        for phase in range(0, 8):
            self.assertEqual(choose_count(phase, gray(7), fall), 100)
        self.assertEqual(choose_count(3, gray(7), gray(511)), 0)

    def test_skew_of_a_quarter_period(self):
        print("test: every latch gives its exact time for DLL skews up to a quarter period")
        rng = random.Random(3)
        for dll in (-int(7.9 * UNIT_PS), -300, 0, 300, int(7.9 * UNIT_PS)):
            clocks = Clocks(core_phase_ps=777, dll_phase_ps=dll)
            for _ in range(3000):
                time = rng.randint(0, 5_000_000)
                if (time - clocks.core_phase_ps) % (CORE_PS // 2) == 0:
                    continue
                self.assertEqual(clocks.read_time(time), clocks.units(time), (dll, time))

    def test_extension(self):
        print("test: a read within 480 cycles extends to the latch cycle, one at 512 aliases")
        for latch in (0, 5, 511, 512, 1000, 2047):
            for age in (0, 1, 100, 479, 480, 511):
                self.assertEqual(extend_count(latch % 512, latch + age), latch)
            self.assertEqual(extend_count(latch % 512, latch + 512), latch + 512)


class PlacementTest(unittest.TestCase):
    def test_guard_and_range(self):
        print("test: hits within the guard of a reference edge take a stamp for both bunches")
        scenario = fine_scenario(skew=700)
        base = scenario.cursor
        offsets = {}
        for index, offset in enumerate(range(200, 24900, 450)):
            bunch = base + 60 * index
            hit(scenario, bunch, index % 64, offset)
            offsets[bunch] = (index % 64, offset)
            scenario.accept(bunch + 10)
        scenario.epilogue(quiet=scenario.last_activity + 4000)
        ideal = model_of(scenario)
        fine = ideal.stim.fine_model()
        clocks = fine.clocks
        checked = 0
        for bunch, (channel, offset) in offsets.items():
            edge = fine.edges[channel][[e.time for e in fine.edges[channel]].index(bunch * 25000 + offset)]
            expected = clocks.units(bunch * 25000 + offset) - clocks.units(clocks.reference(bunch))
            self.assertIn(bunch, edge.writes)
            self.assertEqual(edge.writes[bunch][0], expected)
            self.assertTrue(STAMP_MIN <= expected <= STAMP_MAX)
            both = len(edge.bunches) == 2
            near = expected < GUARD or expected >= clocks.units(clocks.reference(bunch + 1)) - clocks.units(
                clocks.reference(bunch)) - GUARD
            self.assertEqual(both, near, (offset, expected, edge.bunches))
            checked += 1
        stamps = [signed_stamp(options[0]) for event in ideal.events for options in channel_fields(event).values()]
        self.assertEqual(len(stamps), checked)
        self.assertTrue(min(stamps) < 0)
        self.assertNotIn(NO_STAMP, [stamp & 0xFFF for stamp in stamps])
        self.assertEqual(signed_stamp(NO_STAMP), -2048)

    def test_full_register(self):
        print("test: a second edge while the register is full keeps the first stamp")
        scenario = fine_scenario()
        bunch = scenario.cursor
        hit(scenario, bunch, 5, 6000, 1000)
        scenario.writer.pulse(bunch, 5, 8.0, 1.0)
        scenario.accept(bunch + 10)
        scenario.epilogue(quiet=scenario.last_activity + 1000)
        ideal = model_of(scenario)
        fine = ideal.stim.fine_model()
        first, second = fine.edges[5]
        self.assertEqual(first.outcome, gr_fine_model.LATCHED)
        self.assertEqual(second.outcome, gr_fine_model.IGNORED)
        options = channel_fields(ideal.events[0])[(bunch, 5)]
        self.assertEqual(len(options), 1)
        self.assertEqual(options[0], first.writes[bunch][0] & 0xFFF)

    def test_edge_near_a_clear(self):
        print("test: an edge that may meet its register full leaves the stamp or 0x800")
        scenario = fine_scenario()
        bunch = scenario.cursor
        for channel in range(64):
            hit(scenario, bunch, channel, 10000)
        hit(scenario, bunch + 3, 9, 5000)
        scenario.accept(bunch + 3 + 10)
        scenario.epilogue(quiet=scenario.last_activity + 1000)
        ideal = model_of(scenario)
        options = channel_fields(ideal.events[0])[(bunch + 3, 9)]
        self.assertEqual(len(options), 2)
        self.assertEqual(options[1], NO_STAMP)
        alternatives, headers, _counters, bounds = ideal.fine_outputs
        self.assertEqual(len(alternatives), 1)
        self.assertEqual(len(headers), 1)
        self.assertEqual(bounds["CNT_FINE_NO_STAMP"], (0, 1))


    def test_guard_stamp_past_the_range(self):
        print("test: a guard stamp past 339, from references decoded apart, is not written")
        scenario = fine_scenario(skew=0)
        bunch = scenario.cursor
        scenario.writer.reference_flips(bunch, FALL_BUBBLES[0])
        scenario.writer.reference_flips(bunch + 1, FALL_BUBBLES[1])
        clocks = Clocks(core_phase_ps=1000)
        early = clocks.read_time(clocks.reference(bunch), FALL_BUBBLES[0])
        late = clocks.read_time(clocks.reference(bunch + 1), FALL_BUBBLES[1])
        offset = next(offset for offset in range(1000, 3000)
                      if clocks.read_time((bunch + 1) * 25000 + offset) - late == GUARD - 1)
        self.assertGreater(GUARD - 1 + late - early, STAMP_MAX)
        hit(scenario, bunch + 1, 7, offset)
        scenario.accept(bunch + 1 + 10)
        scenario.epilogue(quiet=scenario.last_activity + 1000)
        ideal = model_of(scenario)
        fine = ideal.stim.fine_model()
        edge = fine.edges[7][0]
        self.assertEqual(edge.bunches, [bunch, bunch + 1])
        self.assertEqual(list(edge.writes), [bunch + 1])
        self.assertEqual(edge.writes[bunch + 1][0], GUARD - 1)
        self.assertEqual(channel_fields(ideal.events[0])[(bunch + 1, 7)], [GUARD - 1])
        self.assertEqual(ideal.fine_outputs[3]["CNT_FINE_NO_BUNCH"], (0, 0))

    def test_lost_reference(self):
        print("test: a hit whose reference edge was lost finds no bunch unless a neighbour takes it in range")
        scenario = fine_scenario(skew=0)
        bunch = scenario.cursor
        scenario.writer.reference_flips(bunch, BAD_PATTERN)
        hit(scenario, bunch, 1, 12000)
        hit(scenario, bunch, 2, 1200)
        scenario.accept(bunch + 10)
        scenario.epilogue(quiet=scenario.last_activity + 1000)
        ideal = model_of(scenario)
        fields = channel_fields(ideal.events[0])
        self.assertEqual(fields[(bunch, 1)], [NO_STAMP])
        self.assertEqual(fields[(bunch, 2)], [NO_STAMP])
        bounds = ideal.fine_outputs[3]
        self.assertEqual(bounds["CNT_FINE_NO_BUNCH"], (1, 2))
        self.assertEqual(bounds["CNT_FINE_BAD_TAPS"], (1, 1))


class FrameTest(unittest.TestCase):
    def test_time_source_and_flag(self):
        print("test: header 0 bit 27, the stamp in the time field, no_stamp and the counters")
        scenario = fine_scenario(settings=[("TRIG_CTRL", 1)])
        bunch = scenario.cursor
        hit(scenario, bunch, 3, 7000)
        scenario.accept(bunch + 10)
        scenario.writer.ext(bunch + 100, 4.0, 8.0)
        scenario.accept(bunch + 110)
        hit(scenario, bunch + 200, 4, 7000, flips=BAD_PATTERN)
        scenario.accept(bunch + 210)
        scenario.epilogue(quiet=scenario.last_activity + 1000)
        ideal = model_of(scenario)
        first, trigger, bad = ideal.events
        for event in ideal.events:
            self.assertEqual(event.words[0] >> 27 & 1, 1)
        self.assertFalse(first.flags & FLAG["no_stamp"])
        self.assertTrue(trigger.flags & FLAG["no_stamp"])
        self.assertTrue(bad.flags & FLAG["no_stamp"])
        self.assertEqual(first.words[1] >> 19 & 1, 0)
        self.assertEqual(trigger.words[1] >> 19 & 1, 1)
        fields = [word & 0xFFF for word in first.words[3:-2]]
        self.assertEqual(sum(field != NO_STAMP for field in fields), 1)
        bounds = ideal.fine_outputs[3]
        self.assertEqual(bounds["CNT_FINE_NO_STAMP"], (65, 65))
        self.assertEqual(bounds["CNT_FINE_BAD_TAPS"], (1, 1))
        self.assertEqual(bounds["CNT_FINE_LOCK_LOSS"], (0, 0))


if __name__ == "__main__":
    unittest.main()
