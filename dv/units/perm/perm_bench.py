"""Permutation search bench"""

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from perm_brute import (EV_ORDER_ACQUIRED, EV_ORDER_REPORT, EV_REORDER, LINEAR, MAX_IONS,
                        BrutePerm, order_reports)

# Merged count of an event, which saturates
MERGED_MAX = 15


def pack_job(job):
    return (job.frame_num << 50 | job.mode << 48 | job.clear << 47 | job.sites << 40
            | job.acquire_margin << 24 | job.acquire_frames << 20
            | job.reorder_margin << 4 | job.reorder_frames)


def pack_site(beat, last):
    value = beat.site << 91 | beat.origin << 85 | beat.fresh << 84 | beat.present << 83
    value |= beat.species << 81 | beat.margin << 65 | int(last)
    for s, score in enumerate(beat.scores):
        value |= (score & 0xFFFF) << (1 + 16 * s)
    return value


def unpack_answer(value):
    return {
        "word2": (value >> 256) & (2**64 - 1),
        "word3": (value >> 192) & (2**64 - 1),
        "conf": [(value >> (128 + i)) & 1 for i in range(MAX_IONS)],
        "species": [(value >> (2 * i)) & 3 for i in range(MAX_IONS)],
    }


def unpack_event(value):
    return {
        "kind": (value >> 60) & 15,
        "merged": (value >> 56) & 15,
        "payload": (value >> 32) & 0xFFFFFF,
        "frame": value & 0xFFFFFFFF,
    }


def double_swap_steps(sites):
    return sum((sites - 2) // 8 - (a + 2) // 8 + 1 for a in range(sites - 3)) if sites >= 4 else 0


def cycle_bound(mode, sites):
    if sites == 0:
        return 4
    if mode == LINEAR:
        return 2 * sites + double_swap_steps(sites) + 24
    return sites + 70


def describe_word2(word):
    return (f"code {word & 0x7FFFFFF:07x} elig {(word >> 27) & 1} streak {(word >> 28) & 15} "
            f"gain {((word >> 32) & 0xFFFFFF) - (1 << 24 if (word >> 55) & 1 else 0)} "
            f"declared {(word >> 56) & 1} acquired {(word >> 57) & 1}")


def describe_word3(word):
    return (f"code {word & 0x7FFFFFF:07x} "
            f"gain {((word >> 32) & 0xFFFFFF) - (1 << 24 if (word >> 55) & 1 else 0)} "
            f"confirmed {(word >> 56) & 127}")


class PermBench:
    """Drives jobs and beats, plays the event queue and checks against the brute force."""

    def __init__(self, dut, log, seed=1, p_valid=1.0, p_ready=1.0, p_report=1.0):
        self.dut = dut
        self.log = log
        self.rng = random.Random(seed)
        self.p_valid = p_valid
        self.p_ready = p_ready
        self.p_report = p_report
        self.brute = BrutePerm()
        self.cycle = 0
        self.events = []
        self.reports = []
        self.errors = []
        self.declarations = []
        self.acquisitions = []
        self.count_reorder = 0
        self.count_acquired = 0
        self.merge_next = set()
        self.merge_pulse = 0
        self.frames = 0
        self.report_hold = False
        self.check_empty = False
        self.merge_delay = 1
        self.latency = {}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle()
        Clock(dut.clk, 3, unit="ns").start()
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def idle(self):
        self.idle_inputs()
        self.dut.perm_result_report_ready.value = 0
        self.dut.result_perm_reorder_merged.value = 0

    def idle_inputs(self):
        dut = self.dut
        dut.track_perm_job_valid.value = 0
        dut.track_perm_job.value = 0
        dut.track_perm_site_valid.value = 0
        dut.track_perm_site.value = 0
        dut.perm_track_answer_ready.value = 0

    def forget(self):
        """Drop the bookkeeping of events and declarations, as after a reset."""
        self.brute.reset()
        self.events = []
        self.declarations = []
        self.acquisitions = []
        self.count_reorder = 0
        self.count_acquired = 0

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.idle()
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.forget()

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    async def tick(self, drive=None):
        """One clock: drive on the falling edge, sample on the rising edge."""
        await FallingEdge(self.dut.clk)
        dut = self.dut
        if drive:
            drive()
        else:
            self.idle_inputs()
        same_cycle = False
        if self.merge_delay == 0 and dut.perm_result_event_valid.value == 1:
            event = unpack_event(int(dut.perm_result_event.value))
            same_cycle = event["kind"] == EV_REORDER and self.take_merge(event)
            self.merge_pulse = int(same_cycle)
        dut.result_perm_reorder_merged.value = self.merge_pulse
        self.merge_pulse = 0
        ready = 0 if self.report_hold else int(self.rng.random() < self.p_report)
        dut.perm_result_report_ready.value = ready
        await RisingEdge(dut.clk)
        self.cycle += 1
        if dut.perm_result_event_valid.value == 1:
            event = unpack_event(int(dut.perm_result_event.value))
            event["cycle"] = self.cycle
            self.events.append(event)
            if event["kind"] == EV_REORDER and self.take_merge(event):
                event["pending"] = True
                self.merge_pulse = int(self.merge_delay == 1)
        if ready and dut.perm_result_report_valid.value == 1:
            event = unpack_event(int(dut.perm_result_report.value))
            event["cycle"] = self.cycle
            self.events.append(event)
        self.count_reorder += int(dut.perm_count_reorder.value)
        self.count_acquired += int(dut.perm_count_order_acquired.value)

    def take_merge(self, event):
        """Send this reorder event to a pending register when the test asked for it."""
        if "all" in self.merge_next or event["frame"] in self.merge_next:
            return True
        return False

    async def frame(self, job, beats, limit=4000):
        """Send one job and its site beats, take the answer, check it."""
        dut = self.dut
        rng = self.rng
        expected = self.brute.frame(job, beats)
        state = {"job": False, "index": 0, "answer": None, "last": None, "offered": False}
        words = [pack_site(b, i == len(beats) - 1) for i, b in enumerate(beats)]

        def drive():
            if not state["job"]:
                dut.track_perm_job.value = pack_job(job)
                dut.track_perm_job_valid.value = 1
            else:
                dut.track_perm_job_valid.value = 0
            index = state["index"]
            if state["job"] and index < len(words):
                offer = state["offered"] or rng.random() < self.p_valid
                state["offered"] = offer
                dut.track_perm_site_valid.value = int(offer)
                dut.track_perm_site.value = words[index] if offer else 0
            else:
                dut.track_perm_site_valid.value = 0
            dut.perm_track_answer_ready.value = int(rng.random() < self.p_ready)

        start = self.cycle
        while state["answer"] is None:
            await self.tick(drive)
            if self.cycle - start > limit:
                raise AssertionError(f"frame {job.frame_num}: no answer after {limit} cycles")
            if not state["job"]:
                if dut.track_perm_job_ready.value == 1:
                    state["job"] = True
                    if not words:
                        state["last"] = self.cycle
                continue
            if (dut.track_perm_site_valid.value == 1 and dut.track_perm_site_ready.value == 1):
                state["index"] += 1
                state["offered"] = False
                if state["index"] == len(words):
                    state["last"] = self.cycle
            if dut.perm_track_answer_valid.value == 1 and dut.perm_track_answer_ready.value == 1:
                if state["index"] < len(words):
                    self.error(f"frame {job.frame_num}: answer before the last site beat")
                state["answer"] = unpack_answer(int(dut.perm_track_answer.value))
                state["answer_cycle"] = self.cycle
        self.frames += 1

        if state["answer"] is not None:
            self.compare(job, expected, state["answer"])
            taken = state["answer_cycle"] - state["last"]
            bound = cycle_bound(job.mode, job.sites)
            if taken > bound and self.p_ready == 1.0 and (job.sites or self.check_empty):
                self.error(f"frame {job.frame_num}: answer {taken} cycles after the last beat, "
                           f"bound {bound} (mode {job.mode}, S {job.sites})")
            expected.cycles = taken
            if self.p_ready == 1.0:
                key = (job.mode, job.sites)
                self.latency[key] = max(self.latency.get(key, 0), taken)
            expected.seen = state["answer"]
        if expected.declared:
            self.declarations.append((job.frame_num, expected))
        if expected.acquired:
            self.acquisitions.append((job.frame_num, expected))
        return expected

    def compare(self, job, expected, answer):
        where = f"frame {job.frame_num} (mode {job.mode}, S {job.sites})"
        if answer["word2"] != expected.word2:
            self.error(f"{where}: word 2 seen [{describe_word2(answer['word2'])}] "
                       f"expected [{describe_word2(expected.word2)}]")
        if answer["word3"] != expected.word3:
            self.error(f"{where}: word 3 seen [{describe_word3(answer['word3'])}] "
                       f"expected [{describe_word3(expected.word3)}]")
        seen = [(answer["conf"][i], answer["species"][i]) for i in range(job.sites)]
        if seen != expected.entries:
            self.error(f"{where}: order seen {seen} expected {expected.entries}")

    async def drain(self, cycles=400):
        for _ in range(cycles):
            await self.tick()

    def check_events(self):
        """Check the event stream against the frames' declarations and acquisitions."""
        acquired = [e for e in self.events if e["kind"] == EV_ORDER_ACQUIRED]
        want = [(f, o.events[-1][1]) for f, o in self.acquisitions]
        seen = [(e["frame"], e["payload"]) for e in acquired]
        if seen != want:
            self.error(f"order-acquired events seen {format_pairs(seen)} expected {format_pairs(want)}")
        for e in acquired:
            if e["merged"] != 0:
                self.error(f"order-acquired event of frame {e['frame']} has merged {e['merged']}")

        stream = [e for e in self.events if e["kind"] in (EV_REORDER, EV_ORDER_REPORT)]
        queue = list(self.declarations)
        position = 0
        while position < len(stream):
            event = stream[position]
            position += 1
            if event["kind"] == EV_ORDER_REPORT:
                self.error(f"order report {event['payload']:06x} of frame {event['frame']} "
                           f"at cycle {event['cycle']} that no reorder owes")
                continue
            stands_for = max(event["merged"], 1)
            if event["merged"] == MERGED_MAX:
                # A saturated count stands for 15 or more, up to the event's own frame
                frames = [frame_num for frame_num, _ in queue]
                if event["frame"] in frames[MERGED_MAX - 1:]:
                    stands_for = frames.index(event["frame"], MERGED_MAX - 1) + 1
            if len(queue) < stands_for:
                self.error(f"reorder event of frame {event['frame']} (merged {event['merged']}) "
                           f"with {len(queue)} declarations left")
                queue = []
                continue
            taken = queue[:stands_for]
            queue = queue[stands_for:]
            frame_num, outcome = taken[-1]
            payload = outcome.events[0][1]
            if event["frame"] != frame_num or event["payload"] != payload:
                self.error(f"reorder event seen frame {event['frame']} payload "
                           f"{event['payload']:06x}, expected frame {frame_num} payload "
                           f"{payload:06x}")
            owed = (event.get("pending", False) or stands_for > 1
                    or any(o.series_owed for _, o in taken))
            if not owed:
                continue
            want = order_reports(outcome.entries)
            got = stream[position:position + len(want)]
            position += len(got)
            for r, payload in enumerate(want):
                if r >= len(got):
                    self.error(f"series of frame {frame_num}: report {r} missing")
                    break
                report = got[r]
                if (report["kind"] != EV_ORDER_REPORT or report["payload"] != payload
                        or report["frame"] != frame_num or report["merged"] != 0):
                    self.error(f"series of frame {frame_num}: report {r} seen kind "
                               f"{report['kind']} frame {report['frame']} payload "
                               f"{report['payload']:06x} merged {report['merged']}, expected "
                               f"payload {payload:06x}")
                    break
        for frame_num, _ in queue:
            self.error(f"reorder declared in frame {frame_num} never raised")

        # Reorder ahead of order acquired in the same frame
        for i, e in enumerate(self.events):
            if e["kind"] == EV_ORDER_ACQUIRED:
                for later in self.events[i + 1:]:
                    if (later["kind"] == EV_REORDER and later["frame"] == e["frame"]
                            and later["merged"] == 0):
                        self.error(f"frame {e['frame']}: order acquired raised before its reorder")

        if self.count_reorder != len(self.declarations):
            self.error(f"perm_count_reorder pulsed {self.count_reorder} times, "
                       f"{len(self.declarations)} reorders declared")
        if self.count_acquired != len(self.acquisitions):
            self.error(f"perm_count_order_acquired pulsed {self.count_acquired} times, "
                       f"{len(self.acquisitions)} frames acquired")

    def finish(self):
        self.check_events()
        for (mode, sites), taken in sorted(self.latency.items()):
            self.log.info("mode %d, %d sites: answer at most %d cycles after the last beat "
                          "(bound %d)", mode, sites, taken, cycle_bound(mode, sites))
        self.log.info("%d frames, %d reorders, %d acquiring frames, %d events, %d errors",
                      self.frames, len(self.declarations), len(self.acquisitions),
                      len(self.events), len(self.errors))
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def format_pairs(pairs):
    return "[" + ", ".join(f"({f}, {p:06x})" for f, p in pairs[:12]) + \
        (" ..." if len(pairs) > 12 else "") + "]"

