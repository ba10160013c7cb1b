# Reference model self-checks

import os
import random
import sys
import tempfile
import unittest
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gr_model  # noqa: E402
from gr_model import FLAG, Model, Stimulus, convert, fcmd_decode, fcmd_encode, frame_crc  # noqa: E402
from gr_stim import Scenario  # noqa: E402


def bitwise_crc(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def column_words(words):
    found = []
    index = 2
    while index < len(words) - 2:
        found.append(words[index])
        index += 1 + (words[index] & 0x7F)
    return found


def run_scenario(scenario):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.stim")
        scenario.writer.save(path)
        model = Model(Stimulus.read(path))
        model.run()
    return model


class HammingTest(unittest.TestCase):
    def test_command_codes(self):
        print("test: fast command code table")
        table = {0: 0x00, 1: 0x87, 2: 0x99, 3: 0x1E, 4: 0xAA, 5: 0x2D, 6: 0x33}
        for data, code in table.items():
            self.assertEqual(fcmd_encode(data), code, f"data {data}")

    def test_even_parity_and_clean_decode(self):
        print("test: every code word decodes without error")
        for data in range(16):
            code = fcmd_encode(data)
            self.assertEqual(bin(code).count("1") % 2, 0)
            self.assertEqual(fcmd_decode(code), (data, "ok"))

    def test_single_errors_corrected(self):
        print("test: every single error is corrected")
        for data in range(16):
            for bit in range(8):
                self.assertEqual(fcmd_decode(fcmd_encode(data) ^ (1 << bit)), (data, "sec"), f"{data} bit {bit}")

    def test_double_errors_dropped(self):
        print("test: every double error is dropped as IDLE")
        for data in range(16):
            for first in range(8):
                for second in range(first + 1, 8):
                    code = fcmd_encode(data) ^ (1 << first) ^ (1 << second)
                    self.assertEqual(fcmd_decode(code), (gr_model.CMD_IDLE, "ded"))


class CrcTest(unittest.TestCase):
    def test_check_value(self):
        print("test: CRC-32 check value")
        self.assertEqual(bitwise_crc(b"123456789"), 0xCBF43926)
        self.assertEqual(zlib.crc32(b"123456789"), 0xCBF43926)

    def test_frame_crc_matches_zlib(self):
        print("test: CRC of a known frame, most significant byte first")
        words = [0xA4000005, 0x12300005 | (1 << 9), 0xE0000005]
        data = b"".join(word.to_bytes(4, "big") for word in words)
        self.assertEqual(frame_crc(words), zlib.crc32(data))
        self.assertEqual(frame_crc(words), bitwise_crc(data))
        self.assertEqual(data[:4], bytes([0xA4, 0x00, 0x00, 0x05]))


class ConversionTest(unittest.TestCase):
    def test_codes(self):
        print("test: conversion codes at 12-bit weight")
        self.assertEqual(convert(1000.3, 0.2, 12), (1000, ""))
        self.assertEqual(convert(1000.3, 0.8, 12), (1001, ""))
        self.assertEqual(convert(1001.0, 0.5, 10), (1000, ""))
        self.assertEqual(convert(5000.0, 0.5, 10), (1023 << 2, "timeout"))
        self.assertEqual(convert(-1.0, 0.5, 8), (0, "stuck"))

    def test_pedestal_reference(self):
        print("test: pedestal finalization against NumPy")
        rng = random.Random(3)
        for rms in (0.5, 1.0, 3.7, 20.0):
            samples = [max(0, int(round(rng.gauss(800, rms)))) for _ in range(1024)]
            mean, std = gr_model.pedestal_reference(samples)
            entry = gr_model.pedestal_finalize(samples, 10)
            self.assertLessEqual(abs(entry["ped"] / 16 - mean), 1 / 32)
            self.assertLessEqual(abs(entry["rms"] / 16 - std), 1 / 16)


class MatchingTest(unittest.TestCase):
    """Latency 4, window 1: hits at t0, t0+1, t0+3 and accepts at t0+5, t0+6, t0+8, t0+10."""

    def setUp(self):
        scenario = Scenario("matching example", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4), ("WINDOW", 1)])
        self.t0 = start + 50
        t0 = self.t0
        scenario.hit(t0, [1])
        scenario.hit(t0 + 1, [2])
        scenario.hit(t0 + 3, [3])
        scenario.writer.pulse(t0 + 20, 4, offset=20.0, width=10.0)
        scenario.writer.pulse(t0 + 22, 5)
        scenario.writer.pulse(t0 + 23, 5)
        for accept in (5, 6, 8, 10, 25, 27):
            scenario.accept(t0 + accept)
        scenario.writer.end(t0 + 100, 10)
        self.model = run_scenario(scenario)

    def test_earliest_accept_and_release(self):
        print("test: hand-worked matching example")
        t0 = self.t0
        events = self.model.events
        self.assertEqual(len(events), 6)
        self.assertEqual([column.bunch for column in events[0].columns], [t0, t0 + 1])
        self.assertEqual(events[1].columns, [])
        self.assertEqual([column.bunch for column in events[2].columns], [t0 + 3])
        self.assertEqual(events[3].columns, [])
        self.assertEqual([event.evnum for event in events], list(range(6)))

    def test_header_and_offsets(self):
        print("test: header BCID and bunch offsets")
        event = self.model.events[0]
        bcid = (self.t0 + 1 - 40) % 4096
        self.assertEqual(event.bcid, bcid)
        header1 = event.words[1]
        self.assertEqual(header1 >> 20, bcid)
        self.assertEqual(header1 & 0x1FF, 4 + 2 * 65)
        offsets = [(word >> 8) & 3 for word in column_words(event.words)]
        self.assertEqual(offsets, [1, 0])
        self.assertEqual(event.words[-1], frame_crc(event.words[:-1]))

    def test_hit_edges(self):
        print("test: one hit per pulse train, in its first bunch")
        t0 = self.t0
        events = self.model.events
        # A pulse from 20 ns to 30 ns spans two bunches and hits the first
        self.assertEqual([column.bunch for column in events[4].columns], [t0 + 20])
        # Pulses in consecutive bunches on one channel give one hit
        self.assertEqual([column.bunch for column in events[5].columns], [t0 + 22])
        self.assertEqual(events[5].columns[0].hit, 1 << 5)


class BcidTest(unittest.TestCase):
    def test_resync_inside_latency(self):
        print("test: header BCID across a RESYNC inside the latency")
        scenario = Scenario("resync", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 50), ("BC0_OFFSET", 7)])
        t0 = start + 100
        scenario.hit(t0, [9])
        scenario.writer.command(t0 + 20, "RESYNC")
        scenario.accept(t0 + 50)
        scenario.hit(t0 + 200, [9])
        scenario.accept(t0 + 250)
        scenario.writer.end(t0 + 400, 10)
        model = run_scenario(scenario)
        self.assertEqual(model.events[0].bcid, (t0 - 40) % 4096)
        self.assertEqual(model.events[1].bcid, 7 + 180)


class FrameTest(unittest.TestCase):
    def test_truncation_keeps_empty_column_word(self):
        print("test: truncation at 70 words keeps the second column word with no channel")
        scenario = Scenario("truncation", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 10), ("WINDOW", 1), ("TRUNC_LIMIT", 70)])
        t0 = start + 100
        scenario.hit(t0, [1])
        scenario.hit(t0 + 1, [2])
        scenario.accept(t0 + 11)
        scenario.writer.end(t0 + 100, 10)
        model = run_scenario(scenario)
        words = model.events[0].words
        self.assertEqual(len(words), 70)
        self.assertEqual(words[1] & 0x1FF, 70)
        self.assertTrue(words[1] & (FLAG["truncated"] << 9))
        self.assertEqual(words[2] & 0x7F, 64)
        self.assertEqual(words[67] >> 28, 0xC)
        self.assertEqual(words[67] & 0x7F, 0)
        self.assertTrue(words[68] & (1 << 18))


class ColumnFaultTest(unittest.TestCase):
    def test_faults_count_converted_columns(self):
        print("test: conversion faults and stale entries count once per converted column")
        scenario = Scenario("column faults", "test_model.py", 1)
        stale = gr_model.ped_entry(ped=16 * 300, thr=0, res_tag=0)
        start = scenario.prologue([("LATENCY", 6), ("WINDOW", 1), ("PED_CTRL", 0b0001)], pedestal=[(0, 3, stale)])
        t0 = start + 100
        never = (5000.0, 0.5)
        stuck = (-1.0, 0.5)

        # Two timeouts in the first column, a timeout and a stuck comparator in the second
        for channel, charge, time in ((1, never, 800), (2, 900, never), (3, 900, 800)):
            scenario.writer.pulse(t0, channel)
            scenario.writer.amem(t0, channel, charge, time)
        for channel, charge, time in ((4, never, 800), (5, stuck, 800), (3, 900, 800)):
            scenario.writer.pulse(t0 + 1, channel)
            scenario.writer.amem(t0 + 1, channel, charge, time)
        scenario.accept(t0 + 7)
        scenario.writer.end(t0 + 100, 10)
        model = run_scenario(scenario)
        self.assertEqual(len(model.events[0].columns), 2)
        self.assertTrue(model.events[0].flags & FLAG["conv_timeout"])
        self.assertEqual(model.counters["CNT_CONV_TIMEOUT"], 2)
        self.assertEqual(model.counters["CNT_CONV_STUCK"], 1)
        self.assertEqual(model.counters["CNT_PED_STALE"], 2)
        self.assertEqual(model.core_counters["timeouts"], 3)
        self.assertEqual(model.core_counters["stale"], 2)


class StatusTest(unittest.TestCase):
    def run_both(self, scenario):
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "case.stim")
            scenario.writer.save(path)
            ideal, estimate, _comparison = gr_model.run_model(path)
        return ideal, estimate

    def test_quiet_status(self):
        print("test: free columns, queue level and train phase at quiet time")
        scenario = Scenario("status", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4), ("DEPTH", 9)])
        scenario.hit(start + 100, [6])
        scenario.accept(start + 104)
        scenario.status_read(start + 3000)
        scenario.writer.end(start + 9000, 10)
        ideal, estimate = self.run_both(scenario)
        (start, address, count, value, mask), = gr_model.merged_reads(ideal, estimate, lossy=True)
        self.assertEqual((address, count, mask), (0x48, 3, 0xFFFFFF))
        self.assertEqual(value, 7)

    def test_status_during_traffic_is_not_compared(self):
        print("test: a status read whose value changes during the read is not compared")
        scenario = Scenario("status", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4), ("DEPTH", 4)])
        scenario.status_read(start + 50)
        scenario.hit(start + 300, [6])
        scenario.hit(start + 302, [7])
        scenario.writer.end(start + 9000, 10)
        ideal, estimate = self.run_both(scenario)
        (_start, _address, _count, _value, mask), = gr_model.merged_reads(ideal, estimate, lossy=False)
        self.assertEqual(mask, 0xFFFF00)

    def test_overflow_records_take_no_entry(self):
        print("test: overflow records are counted on the last queue entry")
        timing = gr_model.Timing(4)
        timing.push("config", None)
        for kind in ("event", "event", "overflow", "overflow"):
            timing.push(kind, gr_model.Event(0, 0, 0, 0, 0, [], {}))
        timing.push("config", None)
        self.assertEqual(timing.level(), 4)
        for _ in range(3):
            timing.step(0, 1, 1, None)
        self.assertEqual([entry[0] for entry in timing.queue], ["overflow", "overflow", "config"])
        self.assertEqual(timing.level(), 2)

    def test_overflow_fifo_holds_stored_records(self):
        print("test: the overflow FIFO holds only the records that keep their BCID")
        timing = gr_model.Timing(4)
        timing.push("event", gr_model.Event(0, 0, 0, 0, 0, [], {}))
        stored = FLAG["overflow"]
        beyond = FLAG["overflow"] | FLAG["bcid_unknown"]
        for flags in (stored, beyond, stored, beyond):
            timing.push("overflow", gr_model.Event(0, 0, 0, 0, flags, [], {}))
        self.assertEqual(timing.ovf_fifo, 2)

        # Step past the event and the first stored record, then past the rest
        for _ in range(2):
            timing.step(0, 1, 1, None)
        self.assertEqual(timing.ovf_fifo, 1)
        for _ in range(3):
            timing.step(0, 1, 1, None)
        self.assertEqual(timing.ovf_fifo, 0)


class IndirectTest(unittest.TestCase):
    def statistics_scenario(self, events, gains=None):
        scenario = Scenario("statistics", "test_model.py", 1)
        scenario.resolution = 12
        start = scenario.prologue([("LATENCY", 4)])
        scenario.cursor = start
        scenario.indirect_write_at(gr_model.TARGET_STATS, 1, 0b111)
        scenario.indirect_write_at(gr_model.TARGET_STATS, 0, 4 | 1 << 8)
        t0 = scenario.cursor
        for index in range(events):
            bunch = t0 + 200 * index
            if gains:
                scenario.writer.gain(bunch, gains(index))
                scenario.writer.gain(bunch + 1, 0)
            for channel in range(3):
                code = 1000 + 100 * channel + (index % 4) * (channel + 1)
                scenario.writer.amem(bunch, channel, (code + 0.3, 0.2), 500)
            scenario.writer.pulse(bunch, 10 + index % 2 * 5)
            scenario.accept(bunch + 4)
        scenario.cursor = t0 + 200 * events + 2000
        return scenario

    def test_statistics_run_fills_the_table(self):
        print("test: a statistics run over 16 events finalizes the enabled entries")
        scenario = self.statistics_scenario(18)
        scenario.indirect_read(gr_model.TARGET_STATS, 0)
        scenario.writer.end(scenario.cursor, 10)
        model = run_scenario(scenario)
        for channel in range(3):
            samples = [1000 + 100 * channel + (index % 4) * (channel + 1) for index in range(16)]
            self.assertEqual(model.stats.samples[channel], samples)
            fields = gr_model.pedestal_finalize(samples, 4)
            entry = model.ped[channel]
            self.assertEqual(entry >> 61, 4)
            self.assertEqual((entry >> 48) & 0x1F, 12)
            self.assertEqual((entry >> 32) & 0xFFFF, fields["ped"])
            self.assertEqual((entry >> 16) & 0xFFFF, fields["rms"])
            self.assertEqual(entry & 0xFFFF, fields["thr"])
        self.assertEqual(model.ped[3], gr_model.PED_RESET)
        self.assertEqual(model.read_results[0][3] & 0x1FF, 0x042)
        self.assertEqual(model.core_counters["columns"], 18)
        self.assertEqual(model.core_counters["events"], 18)

    def test_resolution_change_aborts(self):
        print("test: a resolution change aborts the run and lists the unfilled buckets")
        scenario = self.statistics_scenario(16, gains=lambda index: 0b100 if index < 8 else 0)
        stop = scenario.writer.write(scenario.cursor, "RESOLUTION", 10)
        scenario.writer.command(stop + 100, "RESYNC")
        scenario.cursor = stop + 300
        scenario.indirect_read(gr_model.TARGET_STATS, 0)
        scenario.indirect_read(gr_model.TARGET_STATS, 2)
        scenario.writer.end(scenario.cursor, 10)
        model = run_scenario(scenario)
        control, unfilled = model.read_results[0][3], model.read_results[1][3]
        self.assertEqual(control & 0xF, 0b1110)
        self.assertEqual(unfilled & 0xFFFF_FFFF_FFFF_FFFF, 0b100)
        self.assertEqual(model.ped[0] >> 61, 4)
        self.assertEqual(model.ped[2], gr_model.PED_RESET)

    def test_unknown_target_answers_error(self):
        print("test: an unknown indirect target answers ERROR and leaves IND_DATA")
        scenario = Scenario("indirect", "test_model.py", 1)
        scenario.cursor = scenario.prologue([])
        scenario.indirect_read(gr_model.TARGET_PED, 5)
        scenario.indirect_read(7, 1)
        scenario.indirect_read(gr_model.TARGET_STATS, 2)
        scenario.indirect_write_at(gr_model.TARGET_STATS, 2, 1)
        scenario.indirect_read(gr_model.TARGET_COUNTERS, 6)
        scenario.writer.end(scenario.cursor, 10)
        model = run_scenario(scenario)
        results = [value for _start, _address, _count, value, _mask in model.read_results]
        self.assertEqual(results[0] & (1 << 64) - 1, gr_model.PED_RESET)
        self.assertEqual(results[1] & (1 << 64) - 1, gr_model.PED_RESET)
        self.assertEqual(results[1] >> 72, gr_model.STATUS_ERROR)
        self.assertEqual(results[2] >> 72, 0)
        self.assertEqual(results[3] >> 72, gr_model.STATUS_ERROR)


class ResetTest(unittest.TestCase):
    def test_first_bunches_in_reset(self):
        print("test: commands of the bunches in reset are ignored")
        scenario = Scenario("reset", "test_model.py", 1)
        scenario.writer.command(1, "BC0", flips=(0,))
        scenario.writer.command(2, "BC0", flips=(1,))
        scenario.prologue([])
        scenario.writer.end(scenario.cursor + 10, 10)
        model = run_scenario(scenario)
        self.assertEqual(model.counters["CNT_FCMD_SEC"], 1)
        self.assertEqual(model.orbit, 2)

    def test_core_soft_reset_window(self):
        print("test: an accept during a core soft-reset handshake may be lost, and the next accept carries the flag")
        scenario = Scenario("core reset", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4)])
        stop = scenario.writer.write(start, "SOFT_RESET", 2)
        scenario.hit(stop + 2, [1])
        scenario.accept(stop + 6)
        scenario.hit(stop + 40, [1])
        scenario.accept(stop + 44)
        scenario.writer.end(stop + 200, 10)
        model = run_scenario(scenario)
        gr_model.resolve_soft_resets(model)
        self.assertEqual([event.evnum for event in model.events], [0, 1])
        self.assertIs(model.events[0].window, model.windows[0])
        self.assertFalse(model.events[0].flags & FLAG["soft_reset"])
        self.assertTrue(model.events[1].flags & FLAG["soft_reset"])
        self.assertIn("CNT_SRESET_LOST", model.unknown_counters)

    def test_command_error_kept_through_bunch_soft_reset(self):
        print("test: a double error before a bunch soft reset or inside its handshake flags the next event kept")
        scenario = Scenario("command error", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4)])
        scenario.accept(start, columns=0)
        scenario.accept(start + 100, columns=0, flips=(1, 6))
        stop = scenario.writer.write(start + 200, "SOFT_RESET", 1)
        scenario.accept(stop + 100, columns=0)

        # The accept numbered in the handshake is lost and leaves the flag to the next one
        stop = scenario.writer.write(stop + 200, "SOFT_RESET", 1)
        scenario.writer.command(stop + 3, "ACCEPT", flips=(2, 4))
        scenario.accept(stop + 6, columns=0)
        scenario.accept(stop + 100, columns=0)
        scenario.writer.end(stop + 300, 10)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "case.stim")
            scenario.writer.save(path)
            ideal, estimate, _comparison = gr_model.run_model(path)
        self.assertEqual(ideal.counters["CNT_FCMD_DED"], 2)
        self.assertEqual([event.evnum for event in estimate.events], [0, 1, 3])
        for model in (ideal, estimate):
            flagged = [event.evnum for event in model.events if event.flags & FLAG["cmd_error"]]
            self.assertEqual(flagged[0], 1)
        self.assertEqual([event.flags & FLAG["cmd_error"] != 0 for event in estimate.events], [False, True, True])

    def test_number_below_expected_adds_itself(self):
        print("test: after an ECR the frame that ends a soft reset adds its own number to CNT_SRESET_LOST")
        scenario = Scenario("ecr", "test_model.py", 1)
        start = scenario.prologue([("LATENCY", 4)])
        for offset in range(0, 80, 20):
            scenario.accept(start + offset, columns=0)
        scenario.writer.throttle(start + 500, 1)
        scenario.accept(start + 520, columns=0)
        scenario.accept(start + 530, name="ECR", columns=0)
        scenario.accept(start + 540, columns=0)
        scenario.accept(start + 550, columns=0)
        stop = scenario.writer.write(start + 600, "SOFT_RESET", 1)
        scenario.writer.throttle(stop + 50, 0)
        scenario.accept(stop + 100, columns=0)
        stop = scenario.writer.read(stop + 2000, "CNT_SRESET_LOST")
        scenario.writer.end(stop + 100, 1000)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "case.stim")
            scenario.writer.save(path)
            ideal, _estimate, _comparison = gr_model.run_model(path)
        self.assertEqual([event.evnum for event in ideal.events], [0, 1, 2, 3, 2])
        self.assertTrue(ideal.events[4].flags & FLAG["soft_reset"])
        self.assertEqual(ideal.counters["CNT_SRESET_LOST"], 2)
        self.assertEqual(ideal.read_results[-1][3:], (2, 0xFFFF))


class GainSelectionTest(unittest.TestCase):
    def test_pick_rule(self):
        print("test: the gain pick of each mode and its flags")
        pick = gr_model.pick_gain
        auto, high_mode, low_mode = gr_model.GAIN_AUTO, gr_model.GAIN_HIGH, gr_model.GAIN_LOW
        self.assertEqual(pick(auto, 0xA00, 0, (0x9FF, ""), (300, "")), (1, 0x9FF, set()))
        self.assertEqual(pick(auto, 0xA00, 0, (0xA00, ""), (300, "")), (0, 300, set()))
        self.assertEqual(pick(auto, 0xFFF, 1, (4092, "timeout"), (900, "")), (0, 900, set()))
        self.assertEqual(pick(auto, 0xF00, 1, (4092, "timeout"), (4092, "timeout")), (0, 4092, {"timeout"}))
        self.assertEqual(pick(auto, 0xF00, 1, (0, "stuck"), (500, "")), (1, 0, {"stuck"}))
        self.assertEqual(pick(auto, 0, 1, (0, "stuck"), (500, "")), (0, 500, {"stuck"}))
        self.assertEqual(pick(auto, 0xF00, 1, (800, ""), (4092, "timeout")), (1, 800, set()))
        self.assertEqual(pick(high_mode, 0, 0, (4092, "timeout"), (0, "stuck")), (1, 4092, {"timeout", "stuck"}))
        self.assertEqual(pick(low_mode, 0xF00, 1, (200, ""), (4092, "timeout")), (0, 4092, {"timeout"}))
        self.assertEqual(pick(gr_model.GAIN_EXTERNAL, 0, 1, (200, ""), (0, "stuck")), (1, 200, set()))
        self.assertEqual(pick(gr_model.GAIN_EXTERNAL, 0, 0, (200, ""), (0, "stuck")), (0, 0, {"stuck"}))

    def test_register_and_single_lines(self):
        print("test: GAIN_CTRL reset and read-zero bits, single-sample lines give both gains one value")
        scenario = Scenario("gain register", "test_model.py", 1)
        scenario.cursor = scenario.prologue([])
        stop = scenario.writer.write(scenario.cursor, "GAIN_CTRL", 0x123F)
        stop = scenario.writer.read(stop + 20, "GAIN_CTRL")
        scenario.writer.end(stop + 100, 10)
        model = run_scenario(scenario)
        self.assertEqual(gr_model.REG["GAIN_CTRL"][3], 0xF000)
        self.assertEqual(model.read_results[0][3:], (0x1233, 0xFFFF))
        self.assertEqual(model.stim.stored(0, 5)[4:], model.stim.stored(0, 5)[:2])

    def auto_scenario(self, mode=1, switch=0x800, mask=0):
        scenario = Scenario("gain modes", "test_model.py", 1)
        scenario.resolution = 10
        settings = [("LATENCY", 4), ("RESOLUTION", 10), ("GAIN_CTRL", switch << 4 | mode), ("CH_MASK", mask),
                    ("PED_CTRL", 0b1100)]
        start = scenario.prologue(settings)
        return scenario, start

    def test_auto_pick_in_frames(self):
        print("test: AUTO picks per channel, mode field, CNT_GAIN_LOW before suppression and masked channels")
        scenario, start = self.auto_scenario(mask=1 << 3)
        writer = scenario.writer
        writer.amdual(start, 0, ((0x7FF >> 2) * 4 + 1.2, 0.2), (600.0 + 1.2, 0.2), 500)
        writer.amdual(start, 1, ((0x800 >> 2) * 4 + 1.2, 0.2), (0.5, 0.2), 500)
        writer.amdual(start, 2, (4500.0, 0.5), (1000.0 + 1.2, 0.2), 500)
        writer.amdual(start, 3, (4500.0, 0.5), (1000.0 + 1.2, 0.2), 500)
        writer.pulse(start, 0)
        scenario.accept(start + 4)
        writer.end(start + 3000, 10)
        model = run_scenario(scenario)
        words = model.events[0].words
        self.assertEqual(words[2] >> 26 & 3, 1)
        gains = {word >> 26: (word >> 24 & 1, word >> 12 & 0xFFF) for word in words[3:-2]}
        self.assertEqual(gains[0], (1, 0x7FC))
        self.assertNotIn(1, gains)
        self.assertEqual(gains[2], (0, 1000))
        self.assertNotIn(3, gains)
        self.assertEqual(model.counters["CNT_GAIN_LOW"], 2)

    def test_fixed_modes_add_no_low_count(self):
        print("test: HIGH and LOW pick their gain and add nothing to CNT_GAIN_LOW")
        for mode, gain in ((2, 1), (3, 0)):
            scenario, start = self.auto_scenario(mode=mode)
            scenario.writer.amdual(start, 0, (4500.0, 0.5), (1000.0 + 1.2, 0.2), 500)
            scenario.writer.pulse(start, 0)
            scenario.accept(start + 4)
            scenario.writer.end(start + 3000, 10)
            model = run_scenario(scenario)
            words = model.events[0].words
            self.assertEqual(words[3] >> 24 & 1, gain)
            self.assertEqual(bool(model.events[0].flags & FLAG["conv_timeout"]), gain == 1)
            self.assertEqual(model.counters["CNT_GAIN_LOW"], 0)

    def test_mode_follows_the_config_entry(self):
        print("test: an event accepted before a mode change keeps its mode")
        scenario, start = self.auto_scenario(mode=0)
        writer = scenario.writer
        stop = writer.write(start, "GAIN_CTRL", 0x8002)
        scenario.hit(stop - 20, [4])
        scenario.accept(stop - 16)
        writer.command(stop + 100, "RESYNC")
        scenario.hit(stop + 200, [4])
        scenario.accept(stop + 204)
        writer.end(stop + 3000, 10)
        model = run_scenario(scenario)
        self.assertEqual([event.words[2] >> 26 & 3 for event in model.events], [0, 2])
        self.assertEqual([event.cfg["gain_mode"] for event in model.events], [0, 2])

    def dual_statistics(self, mode, run_gain):
        scenario, start = self.auto_scenario(mode=mode, switch=0xF00)
        scenario.cursor = start
        scenario.indirect_write_at(gr_model.TARGET_STATS, 1, 0b11)
        scenario.indirect_write_at(gr_model.TARGET_STATS, 0, 4 | run_gain << 4 | 1 << 8)
        t0 = scenario.cursor
        for index in range(16):
            bunch = t0 + 300 * index
            scenario.writer.gain(bunch, index % 2)
            scenario.writer.gain(bunch + 1, 0)
            for channel in range(2):
                high = 400 * (channel + 1) + 4 * index
                scenario.writer.amdual(bunch, channel, (high + 1.2, 0.2), (100 + 4 * channel + 1.2, 0.2), 500)
            scenario.writer.pulse(bunch, 10)
            scenario.accept(bunch + 4)
        scenario.writer.end(t0 + 300 * 16 + 2000, 10)
        return run_scenario(scenario)

    def test_statistics_rule_per_mode(self):
        print("test: statistics take the run's gain from every channel in a dual mode, the gain bit in EXTERNAL")
        model = self.dual_statistics(1, 0)
        self.assertEqual(model.stats.samples[1], [104] * 16)
        self.assertFalse(model.stats.busy)
        model = self.dual_statistics(1, 1)
        self.assertEqual(model.stats.samples[0], [400 + 4 * index for index in range(16)])
        model = self.dual_statistics(0, 1)
        self.assertEqual(model.stats.samples[0], [400 + 4 * index for index in range(1, 16, 2)])
        self.assertTrue(model.stats.busy)

    def test_mode_change_aborts_statistics(self):
        print("test: a MODE change aborts a statistics run with bit 9, a repeated mode does not")
        for writes, expected in (([], None), ([("GAIN_CTRL", 0xF002)], 0x206),
                                 ([("GAIN_CTRL", 0xF000), ("RESOLUTION", 12)], 0x20E)):
            scenario, start = self.auto_scenario(switch=0xF00)
            scenario.cursor = start
            scenario.indirect_write_at(gr_model.TARGET_STATS, 1, 0b1)
            scenario.indirect_write_at(gr_model.TARGET_STATS, 0, 4 | 1 << 8)
            stop = scenario.cursor
            for register, value in writes:
                stop = scenario.writer.write(stop, register, value) + 20
            scenario.writer.command(stop + 100, "RESYNC")
            scenario.cursor = stop + 300
            scenario.indirect_read(gr_model.TARGET_STATS, 0)
            scenario.writer.end(scenario.cursor, 10)
            model = run_scenario(scenario)
            control = model.read_results[0][3] & 0x20F
            if expected is None:
                self.assertEqual(control, 0x1)
                self.assertEqual(model.finalized, [])
            else:
                self.assertEqual(control, expected)
                self.assertTrue(model.finalized[0][3])


if __name__ == "__main__":
    unittest.main()
