# Train-build reference model self-checks

import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_train_cases import CASES, TrainScenario, check_case  # noqa: E402
from gr_model import GAIN_AUTO, GAIN_HIGH, GAIN_LOW  # noqa: E402
from gr_train_model import (  # noqa: E402
    CHANNELS,
    CONV_FAULT,
    DROP_TO_END_BUNCHES,
    EOE_MARKER,
    MARGIN,
    MODE_SHIFT,
    NO_MAP,
    PED_STALE,
    SOFT_RESET,
    TrainStimulus,
    TrainModel,
    column_cycles,
    hold_words,
    read_windows,
    record_bits,
)


def run_lines(lines):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.stim")
        with open(path, "w") as handle:
            handle.write("# test\n# test\n")
            handle.write("0 build train\n0 chips 2\n")
            handle.write("\n".join(lines) + "\n")
        model = TrainModel(TrainStimulus.read(path))
        model.run()
    return model


def one_train(hit_lines, extra=()):
    lines = ["0 acq 0", "0 conv 1", "10 acq 1"] + list(hit_lines) + ["200 acq 0", "220 conv 0", "224 conv 1",
                                                                      "240 wait conv", "250 token",
                                                                      "251 wait readout"]
    lines += list(extra)
    lines.append("400 end 1000")
    return run_lines(sorted(lines, key=lambda line: int(line.split()[0])))


class RecordTest(unittest.TestCase):
    def test_full_map_length(self):
        print("test: a full map is 18,736 bits, 3.75 ms at 5 MHz")
        self.assertEqual(record_bits(16), 18736)
        self.assertLess(record_bits(16) + 5, 20000)

    def test_full_conversion_bound(self):
        print("test: 16 columns at 12 bits convert within 139,000 core cycles")
        self.assertLessEqual(16 * column_cycles(12), 139000)

    def test_hold_words(self):
        print("test: a map word starting at edge p is sent only if p + 49 <= HOLD_LIMIT")
        for limit in (10, 50, 65, 66, 81, 82, 2000, 20000):
            words = hold_words(limit)
            self.assertLessEqual(17 + 16 * (words - 1) + 49, max(limit, 50))
            self.assertGreater(17 + 16 * words + 49, max(limit, 50))
        self.assertEqual(hold_words(2000), 121)
        self.assertGreaterEqual(hold_words(20000), 16 * 73)


    def test_read_windows(self):
        print("test: a read fetches its first byte 1,412 bunches after the START, a latched field with its first byte")
        windows = read_windows(100, 0x54, 4)
        self.assertEqual(windows[0], (100 + 1412 - 24, 100 + 1412 + 24))
        self.assertEqual(windows[1], windows[0])
        self.assertEqual(windows[2], (100 + 1412 + 900 - 25 - 24, 100 + 1412 + 900 + 24))
        self.assertEqual(read_windows(100, 0x55, 2)[0], windows[0])
        self.assertEqual(read_windows(100, 0x48, 3)[1], (100 + 1412 + 450 - 25 - 24, 100 + 1412 + 450 + 24))


class TrainTest(unittest.TestCase):
    def test_one_column(self):
        print("test: one hit gives one column with BCID, 36 time and 36 charge words")
        model = one_train(["50 disc 0 3 20 40", "50 amem 0 3 1609.2 0.2 809.2 0.2", "52 gain 0 8"])
        first = model.records[0]
        self.assertEqual(first.header, (0b101 << 13) | (1 << 8) | 0x31)
        self.assertEqual(first.words[0], 50 - 10 - 10)
        self.assertEqual(len(first.words), 1 + 2 * CHANNELS)
        self.assertEqual(first.words[1 + 3], (1 << 13) | 809)
        self.assertEqual(first.words[1 + CHANNELS + 3], (1 << 13) | 1609)
        self.assertEqual(first.eoe, EOE_MARKER | (1 << 14))
        self.assertEqual(model.records[1].eoe, EOE_MARKER)
        self.assertEqual(len(model.records[1].words), 0)

    def test_veto_keeps_new_hit(self):
        print("test: a veto in the bunch of a new hit cancels only the previous bunch")
        model = one_train(["60 disc 0 1 20 40", "61 disc 0 2 20 40", "61 veto 0"])
        record = model.records[0]
        self.assertEqual(len(record.columns), 1)
        self.assertEqual(record.columns[0]["bunch"], 61)
        self.assertEqual(model.chips[0].counters["CNT_VETO"], 1)

    def test_token_before_train(self):
        print("test: a token before any train gives no-map records")
        model = run_lines(["0 acq 0", "0 conv 1", "20 token", "21 wait readout", "100 end 10"])
        self.assertEqual([record.eoe for record in model.records], [EOE_MARKER | NO_MAP] * 2)

    def test_soft_reset_loses_map(self):
        print("test: a soft reset while converted loses the map and flags the next train")
        model = run_lines(["0 acq 0", "0 conv 1", "10 acq 1", "50 disc 1 3 20 40", "200 acq 0", "220 conv 0",
                           "224 conv 1", "230 wait conv", "240 wr 1 03 1 01 1550", "1700 token",
                           "1701 wait readout", "1800 end 1000"])
        self.assertEqual(model.records[1].eoe, EOE_MARKER | NO_MAP | SOFT_RESET)
        self.assertTrue(model.chips[1].sreset_flag)
        self.assertEqual(model.chips[1].counters["CNT_SRESET_LOST"], 1)
        self.assertEqual(model.chips[0].counters["CNT_SRESET_LOST"], 0)

    def test_capture_edges(self):
        print("test: columns open from BCID 2 to the second bunch after acquisition ends")
        hits = [f"{bunch} disc 0 {channel} 20 40" for bunch, channel in ((21, 1), (22, 2), (200, 3), (201, 4),
                                                                         (202, 5))]
        model = one_train(hits)
        self.assertEqual([column["bcid"] for column in model.records[0].columns], [2, 180, 181])

    def test_cut_by_soft_reset(self):
        print("test: a soft reset closes a record after the word in progress")
        lines = ["0 acq 0", "0 conv 1", "10 acq 1", "200 acq 0", "220 conv 0", "224 conv 1", "230 wait conv",
                 "250 token", "251 wait token 0", "260 wr 0 03 1 02 1550", "2000 wait readout", "2100 end 1000"]
        lines += [f"{30 + 3 * index} disc 0 {index} 20 40" for index in range(10)]
        model = run_lines(sorted(lines, key=lambda line: int(line.split()[0])))
        record = model.records[0]
        stop = 260 + 1400 - (251 - 1) - 16
        self.assertEqual((record.cut_low, record.cut_high), (-(-stop // 16), -(-(stop + 21) // 16)))
        self.assertEqual(record.eoe >> 25 & 0b101, 0b101)

    def test_conversion_faults(self):
        print("test: a timeout and a stuck comparator set the conversion fault and count once per column")
        model = one_train(["50 disc 0 3 20 40", "50 amem 0 3 4200 0.3 -1 0.5", "50 amem 0 4 4200 0.3 800 0.2",
                           "60 disc 0 5 20 40", "60 amem 0 6 900 0.2 -1 0.5", "70 disc 0 7 20 40"])
        chip = model.chips[0]
        self.assertEqual(model.records[0].eoe & (CONV_FAULT | PED_STALE), CONV_FAULT)
        self.assertEqual(chip.counters["CNT_CONV_TIMEOUT"], 1)
        self.assertEqual(chip.counters["CNT_CONV_STUCK"], 2)
        self.assertEqual(chip.counters["CNT_PED_STALE"], 0)
        self.assertEqual(model.records[1].eoe & CONV_FAULT, 0)

    def test_masked_channel_not_counted(self):
        print("test: a masked channel that would time out neither flags nor counts")
        model = run_lines(["0 acq 0", "0 conv 1", "2 wr 0 10 1 08 1550", "1600 acq 1", "1640 disc 0 4 20 40",
                           "1640 amem 0 3 4200 0.3 4200 0.3", "1800 acq 0", "1820 conv 0", "1824 conv 1",
                           "1840 wait conv", "1850 token", "1851 wait readout", "2000 end 1000"])
        self.assertEqual(len(model.records[0].columns), 1)
        self.assertEqual(model.records[0].eoe & CONV_FAULT, 0)
        self.assertEqual(model.chips[0].counters["CNT_CONV_TIMEOUT"], 0)

    def test_stale_pedestal(self):
        print("test: an entry of another resolution flags and counts only when its gain is processed")
        entry = (2 << 61) | (12 << 48)
        lines = ["0 acq 0", "0 conv 1", f"2 wr 0 30 11 {3 | entry << 16 | 2 << 80:022x} 6050",
                 "6100 wr 0 23 1 04 1550", f"7700 wr 1 30 11 {39 | entry << 16 | 2 << 80:022x} 6050",
                 "13800 wr 1 23 1 01 1550", "15400 acq 1", "15450 disc 0 1 20 40", "15460 disc 0 2 20 40",
                 "15450 disc 1 3 20 40", "15600 acq 0", "15620 conv 0", "15624 conv 1", "15640 wait conv",
                 "15650 token", "15651 wait readout", "15800 end 1000"]
        model = run_lines(sorted(lines, key=lambda line: int(line.split()[0])))
        self.assertEqual([record.eoe & PED_STALE for record in model.records], [PED_STALE, 0])
        self.assertEqual(model.chips[0].counters["CNT_PED_STALE"], 2)
        self.assertEqual(model.chips[1].counters["CNT_PED_STALE"], 0)

    def test_status_registers(self):
        print("test: FREE_COLUMNS, AQ_LEVEL and TRAIN_PHASE follow the phases")
        lines = ["0 acq 0", "0 conv 1", "20 rd 0 48 3 3000", "3100 acq 1", "3130 disc 0 1 20 40",
                 "3200 rd 0 48 3 3000", "6300 acq 0", "6320 conv 0", "6324 conv 1", "6340 wait conv",
                 "6350 rd 0 48 3 3000", "9400 token", "9401 wait readout", "9500 rd 0 4a 1 2100", "11700 end 100"]
        model = run_lines(lines)
        self.assertEqual([(value, mask) for *_rest, value, mask in model.read_results],
                         [(0x000010, 0xFFFFFF), (0x01000D, 0xFFFFFF), (0x030010, 0xFFFFFF), (5, 0xFF)])
        self.assertEqual(model.ambiguous, [])

    def test_status_read_across_change(self):
        print("test: a status read whose value changes while it is fetched makes the case ambiguous")
        model = run_lines(["0 acq 0", "0 conv 1", "20 rd 0 4a 1 2100", "1420 acq 1", "3000 end 100"])
        self.assertTrue(any("changes while" in text for text in model.ambiguous))

    def test_conversion_right_after_acquisition(self):
        print("test: start-conversion two bunches after start-acquisition is ambiguous only with a hit still undecided")
        lines = ["0 acq 0", "0 conv 1", "10 acq 1", "150 disc 0 3 20 40", "200 acq 0", "202 conv 0", "206 conv 1",
                 "210 wait conv", "220 token", "221 wait readout", "400 end 1000"]
        model = run_lines(lines)
        self.assertEqual(model.ambiguous, [])
        self.assertEqual(len(model.records[0].columns), 1)
        model = run_lines(lines[:4] + ["200 disc 0 4 20 40"] + lines[4:])
        self.assertTrue(any("is decided" in text for text in model.ambiguous))

    def test_drop_delays_conversion_end(self):
        print("test: a train converted while a cut map is still dropped ends its conversion after the drop")
        hits = [f"{3050 + 10 * index} disc 1 {index} 20 40" for index in range(4)]
        lines = ["0 acq 0", "0 conv 1", "2 wr 1 2a 4 00640000 3000", "3010 acq 1"] + hits + [
            "3200 acq 0", "3220 conv 0", "3224 conv 1", "3240 wait conv", "3250 token", "3402 acq 1", "3404 acq 0",
            "3406 conv 0", "3410 conv 1", "3500 token", "3501 wait readout", "3600 end 1000"]
        model = run_lines(lines)

        # Chip 1 takes the token at 3301 after the empty map of chip 0 and releases the line at 3398
        cut = model.records[1]
        self.assertEqual((cut.cut_high, len(cut.words), cut.bits()), (3, 4 * 73, 96))
        release = 3301 + 1 + 96
        earliest, latest = release + 16, release + 24
        self.assertEqual(model.chips[1].drop_waits, [(1, earliest, latest)])
        self.assertEqual(model.chips[1].pins["chip_sat"][-1], (latest + DROP_TO_END_BUNCHES + MARGIN, 0))
        self.assertEqual(model.chips[0].drop_waits, [])
        self.assertEqual([record.eoe for record in model.records[2:]], [EOE_MARKER | 1] * 2)
        self.assertEqual(model.ambiguous, [])

        # A drop that may end before the conversion is not counted as a wait, and still holds the end
        model = run_lines([line.replace("00640000", "00640006") for line in lines])
        self.assertEqual(model.chips[1].drop_waits, [])
        self.assertEqual(model.chips[1].pins["chip_sat"][-1], (3406 + 6 + 4 + 10 + MARGIN, 0))

    def test_drop_after_wait(self):
        print("test: a drop is timed from the end of a wait for the readout, and a token during it is noted")
        hits = [f"{3050 + 10 * index} disc 1 {index} 20 40" for index in range(4)]
        lines = ["0 acq 0", "0 conv 1", "2 wr 1 2a 4 00640000 3000", "3010 acq 1"] + hits + [
            "3200 acq 0", "3220 conv 0", "3224 conv 1", "3240 wait conv", "3250 token", "3251 wait readout",
            "3253 acq 1", "3255 acq 0", "3257 conv 0", "3261 conv 1", "3266 token", "3267 wait readout",
            "3400 end 1000"]
        model = run_lines(lines)
        self.assertEqual(model.chips[1].drop_waits, [(1, 3251 - 3 + 16, 3251 + 24)])
        self.assertEqual(model.chips[1].drop_chains, [])
        self.assertTrue(any("token near the end of conversion" in text for text in model.ambiguous))
        model = run_lines([line for line in lines if int(line.split()[0]) < 3253] + ["3256 token", "3257 wait readout",
                                                                                     "3400 end 1000"])
        self.assertEqual(model.chips[1].drop_chains, [3256])
        self.assertEqual(model.ambiguous, [])

    def test_wrong_phase(self):
        print("test: wrong-phase edges are counted")
        model = one_train(["100 conv 0", "104 conv 1"], ["300 acq 1", "310 acq 0"])
        self.assertEqual(model.chips[0].counters["CNT_WRONG_PHASE"], 1)


def gain_train(mode, switch, hit_lines, extra=()):
    """One train of two chips after a GAIN_CTRL write to chip 0."""
    lines = ["0 acq 0", "0 conv 1", f"2 wr 0 3e 2 {(switch << 4) | mode:04x} 2000", "2010 acq 1"]
    lines += [line.replace("@", "2050") for line in hit_lines]
    lines += ["2200 acq 0", "2220 conv 0", "2224 conv 1", "2240 wait conv", "2250 token", "2251 wait readout"]
    lines += list(extra)
    lines.append("2400 end 1000")
    return run_lines(sorted(lines, key=lambda line: int(line.split()[0])))


def charge_word(record, channel, column=0):
    columns = len(record.columns)
    return record.words[columns + 2 * CHANNELS * column + CHANNELS + channel]


class GainTest(unittest.TestCase):
    def test_auto_pick(self):
        print("test: AUTO picks low at SWITCH and above and on a high-gain timeout, and counts every low pick")
        model = gain_train(GAIN_AUTO, 0x800, ["@ disc 0 1 20 40", "@ amdual 0 1 2047.3 0.2 150.3 0.2 900.3 0.2",
                                         "@ amdual 0 2 2048.3 0.2 160.3 0.2 900.3 0.2",
                                         "@ amdual 0 3 5000 0.5 400.3 0.2 900.3 0.2",
                                         "@ amdual 0 4 5000 0.5 5000 0.5 900.3 0.2", "@ disc 1 1 20 40"])
        record = model.records[0]
        mode = GAIN_AUTO << MODE_SHIFT
        self.assertEqual(charge_word(record, 1), mode | (1 << 13) | (1 << 12) | 2047)
        self.assertEqual(charge_word(record, 2), mode | 160)
        self.assertEqual(charge_word(record, 3), mode | 400)
        self.assertEqual(charge_word(record, 4), mode | 4095)
        self.assertEqual(charge_word(record, 0), mode | (1 << 12))
        self.assertEqual(record.eoe & CONV_FAULT, CONV_FAULT)
        self.assertEqual(model.chips[0].counters["CNT_GAIN_LOW"], 3)
        self.assertEqual(model.chips[0].counters["CNT_CONV_TIMEOUT"], 1)
        self.assertEqual(model.chips[1].counters["CNT_GAIN_LOW"], 0)
        self.assertEqual(charge_word(model.records[1], 1) >> MODE_SHIFT, 0)

    def test_timeout_alone_no_fault(self):
        print("test: a high-gain timeout picked low in AUTO is not a fault")
        model = gain_train(GAIN_AUTO, 0xF00, ["@ disc 0 1 20 40", "@ amdual 0 1 5000 0.5 300.3 0.2 900.3 0.2"])
        self.assertEqual(model.records[0].eoe & CONV_FAULT, 0)
        self.assertEqual(charge_word(model.records[0], 1), (GAIN_AUTO << MODE_SHIFT) | (1 << 13) | 300)

    def test_fixed_modes(self):
        print("test: HIGH and LOW take their gain, its timeout, and a stuck comparator of either gain")
        for mode, gain, code in ((GAIN_HIGH, 1, 4095), (GAIN_LOW, 0, 500)):
            model = gain_train(mode, 0x100, ["@ disc 0 1 20 40", "@ amdual 0 1 5000 0.5 500.3 0.2 900.3 0.2"])
            record = model.records[0]
            self.assertEqual(charge_word(record, 1), (mode << MODE_SHIFT) | (1 << 13) | (gain << 12) | code)
            self.assertEqual(bool(record.eoe & CONV_FAULT), mode == GAIN_HIGH)
            self.assertEqual(model.chips[0].counters["CNT_GAIN_LOW"], 0)
        model = gain_train(GAIN_HIGH, 0x100, ["@ disc 0 1 20 40", "@ amdual 0 1 800.3 0.2 -1 0.5 900.3 0.2"])
        self.assertEqual(charge_word(model.records[0], 1) & 0x1FFF, (1 << 12) | 800)
        self.assertEqual(model.chips[0].counters["CNT_CONV_STUCK"], 1)

    def test_external_gain_bit_chooses_sample(self):
        print("test: in EXTERNAL the gain bit captured with the column chooses the converted sample")
        model = one_train(["50 disc 0 1 20 40", "50 disc 0 2 20 40", "50 amdual 0 1 1000.3 0.2 100.3 0.2 900.3 0.2",
                           "50 amdual 0 2 2000.3 0.2 200.3 0.2 900.3 0.2", "49 gain 0 4"])
        record = model.records[0]
        self.assertEqual(charge_word(record, 1), (1 << 13) | 100)
        self.assertEqual(charge_word(record, 2), (1 << 13) | (1 << 12) | 2000)

    def test_switch_zero_and_stuck_high(self):
        print("test: a stuck high-gain comparator is picked high unless SWITCH is 0")
        for switch, gain, code in ((0x400, 1, 0), (0, 0, 300)):
            model = gain_train(GAIN_AUTO, switch, ["@ disc 0 1 20 40", "@ amdual 0 1 -1 0.5 300.3 0.2 900.3 0.2"])
            word = charge_word(model.records[0], 1)
            self.assertEqual(word, (GAIN_AUTO << MODE_SHIFT) | (1 << 13) | (gain << 12) | code)
            self.assertEqual(model.records[0].eoe & CONV_FAULT, CONV_FAULT)

    def test_masked_and_suppressed_words_carry_mode(self):
        print("test: masked and suppressed channels keep the mode bits in their words")
        model = gain_train(GAIN_LOW, 0x800, ["@ disc 0 1 20 40"], ["2 wr 0 10 1 08 1550"])
        record = model.records[0]
        self.assertEqual(charge_word(record, 3), GAIN_LOW << MODE_SHIFT)
        self.assertEqual(record.words[len(record.columns) + 3], GAIN_LOW << MODE_SHIFT)

    def test_gain_ctrl_reads(self):
        print("test: bits 3:2 of GAIN_CTRL read 0")
        model = run_lines(["0 acq 0", "0 conv 1", "2 wr 0 3e 2 c00f 2000", "2010 rd 0 3e 2 2550", "4600 end 100"])
        self.assertEqual([(value, mask) for *_rest, value, mask in model.read_results], [(0xC003, 0xFFFF)])


class CaseTest(unittest.TestCase):
    def test_cases_meet_their_intent(self):
        print("test: every generated case meets its intent and is unambiguous")
        with tempfile.TemporaryDirectory() as folder:
            for name, (function, seed) in CASES.items():
                scenario = TrainScenario(name, seed)
                intent = function(scenario)
                path = os.path.join(folder, f"{name}.stim")
                scenario.writer.save(path)
                model = TrainModel(TrainStimulus.read(path))
                model.run()
                self.assertEqual(check_case(name, model, intent), [], name)


if __name__ == "__main__":
    unittest.main()
