#!/usr/bin/env python3
"""Write the case files of the long random top-level run."""

import argparse
import collections
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import numpy as np  # noqa: E402

import acftxn  # noqa: E402
import gen_cases  # noqa: E402
from acfmodel import codes  # noqa: E402
from acftxn import constants as k  # noqa: E402
from acftxn import parity  # noqa: E402
from acftxn import scenario as model  # noqa: E402
from acftxn.profile import RESET  # noqa: E402
from corner_cases import FALLBACK_POINTS  # noqa: E402
from gen_cases import HARD, SOFT1, SOFT3, Tags, t_max  # noqa: E402
from parity_cases import in_turn  # noqa: E402

# Eb/N0 points per code that give both OK after some iterations and UNCORRECTABLE
AWGN_POINTS = {
    (0, 1): (2.5, 3.0), (0, 3): (1.5, 2.0),
    (1, 1): (3.5, 4.0), (1, 3): (2.5, 3.0),
    (2, 1): (4.0, 4.5), (2, 3): (3.5, 3.75),
}

# Episode weights
EPISODES = (
    ("burst", 30),
    ("soft_stream", 10),
    ("hard_stream", 6),
    ("commit_round", 8),
    ("recode", 4),
    ("commit_same_cycle", 3),
    ("parity_dispatch", 4),
    ("parity_staging", 2),
    ("parity_behind", 4),
    ("parity_between", 5),
    ("parity_after_last", 2),
    ("abort_held", 5),
    ("abort_inflight", 8),
    ("abort_same_cycle", 3),
    ("abort_record", 3),
    ("full_queue", 4),
    ("abort_soft_queue", 3),
    ("completion_hold", 3),
    ("invalid_commands", 3),
    ("quiet_check", 4),
    ("framing", 6),
    ("reset", 2),
    ("state_hit", 4),
    ("state_traffic", 5),
    ("contexts_traffic", 6),
    ("track_seed", 3),
)

# Read-threshold tracking runs in two slots under a bound of TRACK_REACH. A tracked job's read 0 at
# offset o holds the cells whose margin to the nominal threshold, in steps, lies below o, so the
# reads of a job nest from offset to offset. Margins are exponential with a mean of MARGIN_MEAN
# steps, which moves about 0.2 % of the cells per step.
TRACKED_SLOTS = 2
TRACK_REACH = 4
MARGIN_MEAN = 500.0
TRACK_LIMITS = (0, 1, 2, 3, 5, 8)

# Episodes whose jobs are named in state parity hits: their reads stay the same at every offset,
# because a hit needs the same iterations whatever the offset
SAME_READS_EPISODES = ("state_hit", "state_traffic")

POLICY_NAMES = {0: "none", HARD: "H", SOFT1: "S1", SOFT3: "S3", HARD | SOFT1: "H+S1", HARD | SOFT3: "H+S3",
                SOFT1 | SOFT3: "S1+S3", HARD | SOFT1 | SOFT3: "H+S1+S3"}
CODE_NAMES = {0: "(63,45)", 1: "(255,191)", 2: "(1023,813)"}


class RandomRun:
    def __init__(self, sc, jobs, table_share=0.0):
        self.sc = sc
        self.rng = sc.rng
        self.target = jobs
        self.table_share = table_share
        self.tags = Tags()
        self.layout = [None] * k.NUM_SLOTS
        self.since_idle = 0
        self.events = collections.Counter()
        self.tracked = sorted(int(slot) for slot in self.rng.choice(k.NUM_SLOTS, TRACKED_SLOTS, replace=False))
        self.same_reads = False
        sc.spread = self.spread

    # Profiles
    def random_map1(self):
        return tuple(int(v) for v in (self.rng.integers(1, 16), -self.rng.integers(1, 16)))

    def random_map3(self):
        # Reliable 0 to reliable 1 along the LOW_FIRST and HIGH_FIRST walks
        magnitudes = sorted(int(v) for v in self.rng.integers(1, 16, 2))
        weak, strong = magnitudes
        return (strong, weak, weak, -weak, weak, -weak, -weak, -strong)

    def shortening(self, code):
        c = codes.CODES[code]
        return int(self.rng.choice([0, 0, int(self.rng.integers(1, c.k - 1)), c.k - 1]))

    def program(self, slot, code, shortening, policy, commit=True, kmax=None):
        kmax = int(self.rng.integers(1, 9)) if kmax is None else kmax
        tau = int(self.rng.integers(2, 9))
        lam = int(self.rng.integers(2, 9))
        map1 = self.random_map1() if self.rng.random() < 0.3 else (6, -6)
        map3 = self.random_map3() if self.rng.random() < 0.3 else (12, 4, 4, -4, 4, -4, -4, -12)
        limit = int(self.rng.choice(TRACK_LIMITS)) if slot in self.tracked else 0
        # Draw the algorithm only when table mode is asked for, so that a min-sum run keeps its seeds' draws
        algorithm = k.ALGORITHM_MINSUM
        if self.table_share > 0 and self.rng.random() < self.table_share:
            algorithm = k.ALGORITHM_TABLE
        self.layout[slot] = dict(code=code, shortening=shortening, policy=policy)
        flips = self.sc.events.count(("flip", slot))
        err = self.sc.profile(slot, code, shortening, policy, commit=commit, kmax=kmax, tau=tau, lam=lam,
                              map1=map1, map3=map3, limit=limit, algorithm=algorithm)
        if commit:
            if err != 0:
                raise acftxn.ScenarioError(f"commit on slot {slot} refused")
            flipped = self.sc.events.count(("flip", slot)) > flips
            self.events["commit flipped at once" if flipped else "commit pending"] += 1

    def program_all(self):
        """Every policy on one slot, in a random order, with random codes and shortenings."""
        self.idle()
        self.sc.write(k.REG_TRACK_BOUND, TRACK_REACH, expect=0)
        policies = [int(p) for p in self.rng.permutation(8)]
        for slot, policy in enumerate(policies):
            code = int(self.rng.integers(0, 3))
            self.program(slot, code, self.shortening(code), policy)
        self.events["full reprogram"] += 1

    def restage(self, slot):
        """New policy and soft parameters, same code and shortening, so that a command that may bind
        either bank has one pass length."""
        entry = self.layout[slot]
        policy = int(self.rng.integers(0, 8))
        self.program(slot, entry["code"], entry["shortening"], policy, commit=False)

    # Jobs
    def spread(self, sc, job, image):
        """Images by offset of a DECODE job on a tracked slot, from its image at offset 0."""
        if self.same_reads:
            return sc.same_at_every_offset(image, TRACK_REACH)
        read0 = image.reads[0]
        margin = self.rng.exponential(MARGIN_MEAN, read0.size) * np.where(read0 == 1, -1.0, 1.0)
        images = {}
        for offset in range(-TRACK_REACH, TRACK_REACH + 1):
            if offset == 0:
                images[offset] = image
                continue
            moved = (margin < offset).astype(np.uint8)
            images[offset] = sc.image(image.codeword, [moved ^ image.codeword] + image.errors[1:])
        return images

    def decode_image(self, slot, reads):
        entry = self.layout[slot]
        code, shortening, policy = entry["code"], entry["shortening"], entry["policy"]
        c = codes.CODES[code]
        length = c.n - shortening
        roll = self.rng.random()
        if policy & (SOFT1 | SOFT3) and roll < 0.55:
            point = float(self.rng.choice(AWGN_POINTS[code, reads]))
            thresholds = gen_cases.LOW_FIRST if self.rng.random() < 0.5 else gen_cases.HIGH_FIRST
            return self.sc.awgn_image(code, shortening, point, reads, thresholds)
        if roll < 0.85:
            first = int(self.rng.integers(0, min(length, t_max(code)) + 1))
        else:
            first = int(self.rng.integers(0, min(length, 3 * c.j1) + 1))
        others = [int(self.rng.integers(0, min(length, c.j1) + 1)) for _ in range(reads - 1)]
        return self.sc.decode_image(code, shortening, [first] + others)

    def job(self, slot=None, send=True, encode=None, reads=None):
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS)) if slot is None else slot
        entry = self.layout[slot]
        if encode is None:
            encode = self.rng.random() < 0.15
        self.count_job()
        if encode:
            return sc.encode(self.tags(), slot, entry["code"], entry["shortening"], send=send)
        if reads is None:
            three = 0.6 if entry["policy"] & SOFT3 else 0.15
            reads = 3 if self.rng.random() < three else 1
        image = self.decode_image(slot, reads)
        return sc.command(self.tags(), slot, reads=reads, image=image, send=send)

    def count_job(self):
        self.since_idle += 1

    def done(self):
        return len(self.sc.jobs) >= self.target

    def idle(self):
        self.sc.wait_idle()
        self.since_idle = 0

    def random_knobs(self, quiet=False):
        if quiet:
            self.sc.knobs(in_gap=int(self.rng.integers(0, 5)), out_stall=int(self.rng.integers(0, 10)),
                          cpl_stall=int(self.rng.integers(0, 10)), cmd_gap=0)
            return
        stall = int(self.rng.choice([0, 10, 30, 60, 80]))
        cpl = int(self.rng.choice([0, 10, 30, 60, 80]))
        self.sc.knobs(in_gap=int(self.rng.integers(0, 40)), out_stall=stall, cpl_stall=cpl,
                      cmd_gap=int(self.rng.integers(0, 30)))

    def other_slot(self, slot):
        return int(self.rng.choice([s for s in range(k.NUM_SLOTS) if s != slot]))

    def background(self, slot, count, send=True):
        return [self.job(self.other_slot(slot), send=send) for _ in range(count)]

    def soft_slots(self):
        return [s for s in range(k.NUM_SLOTS) if self.layout[s]["policy"] & (SOFT1 | SOFT3)]

    # Episodes
    def burst(self):
        self.random_knobs()
        for _ in range(int(self.rng.integers(8, 40))):
            self.job()
            if self.rng.random() < 0.03:
                self.contexts_write()

    def soft_stream(self):
        slots = self.soft_slots()
        if not slots:
            return self.burst()
        self.random_knobs(quiet=True)
        for _ in range(int(self.rng.integers(10, 30))):
            self.job(int(self.rng.choice(slots)), encode=False)

    def hard_stream(self):
        slots = [s for s in range(k.NUM_SLOTS) if self.layout[s]["policy"] & HARD]
        if not slots:
            return self.burst()
        self.sc.knobs()
        slot = int(self.rng.choice(slots))
        code = self.layout[slot]["code"]
        for _ in range(int(self.rng.integers(10, 40))):
            entry = self.layout[slot]
            self.count_job()
            self.sc.decode(self.tags(), slot, code, entry["shortening"], [int(self.rng.integers(0, t_max(code) + 1))])

    def commit_round(self):
        """A commit that flips at once on a busy slot, then a second one before the drain, with
        commands naming the slot queued behind it and traffic on the other slots."""
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs()
        for _ in range(int(self.rng.integers(3, 9))):
            self.job()
        held = self.job(slot, send=False)
        sc.wait_cmd(held)
        self.restage(slot)
        sc.commit(slot)
        self.events["commit flipped at once"] += 1
        self.background(slot, int(self.rng.integers(1, 5)), send=False)
        on_new = [self.job(slot, send=False) for _ in range(2)]
        if self.rng.random() < 0.5:
            sc.wait_cmd(on_new[-1])
        self.restage(slot)
        sc.commit(slot)
        if sc.pending[slot] is None:
            raise acftxn.ScenarioError("the second commit did not wait for the drain")
        self.events["second commit before the drain"] += 1
        sc.check_pending(slot, True)
        if self.rng.random() < 0.3:
            sc.abort(held.tag)
            self.events["abort of the job that holds a commit"] += 1
        if self.rng.random() < 0.3:
            if sc.commit(slot) != 1:
                raise acftxn.ScenarioError("a third commit was accepted")
            self.events["commit refused while pending"] += 1
        self.background(slot, int(self.rng.integers(0, 3)), send=False)
        if self.rng.random() < 0.3:
            self.count_job()
            sc.command(self.tags(), slot, reads=2, send=False)
            self.events["invalid command behind a pending commit"] += 1
        for _ in range(int(self.rng.integers(1, 3))):
            self.job(slot, send=False)
        self.background(slot, int(self.rng.integers(0, 3)), send=False)
        sc.send()

    def recode(self):
        """New code and shortening on a drained slot, then traffic on it."""
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        code = int(self.rng.integers(0, 3))
        self.program(slot, code, self.shortening(code), int(self.rng.integers(0, 8)))
        self.random_knobs()
        for _ in range(int(self.rng.integers(4, 12))):
            self.job(slot if self.rng.random() < 0.6 else None)

    def commit_same_cycle(self):
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs(quiet=True)
        self.restage(slot)
        self.count_job()
        image = self.decode_image(slot, 1)
        delta = int(self.rng.integers(-2, 3))
        sc.commit_in_admission_cycle(slot, self.tags(), image, delta=delta)
        self.events["commit in the admission cycle"] += 1
        self.background(slot, int(self.rng.integers(0, 4)))

    def inject(self, slot, store, word, **options):
        self.sc.inject(slot, store, word, **options)
        self.sc.read(k.bank_addr(slot, store, word) if store < 2 else k.staging_addr(slot, word))

    def parity_dispatch(self):
        """A flip on the admission bank before the commands: every job on it is a PROFILE_ERROR."""
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs()
        bank, word = sc.admission[slot], int(self.rng.integers(0, 4))
        self.inject(slot, bank, word)
        self.events["flip before dispatch"] += 1
        for _ in range(int(self.rng.integers(1, 5))):
            self.job(slot)
            self.background(slot, int(self.rng.integers(0, 3)))
        self.idle()
        self.inject(slot, bank, word)

    def parity_staging(self):
        """A flipped staging word carried into the bank by a commit, then rewritten."""
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        word = int(self.rng.integers(0, 4))
        self.inject(slot, k.STORE_STAGING, word)
        sc.commit(slot)
        self.events["flip carried by a commit"] += 1
        sc.read(k.bank_addr(slot, sc.admission[slot], word))
        for _ in range(int(self.rng.integers(1, 4))):
            self.job(slot)
        self.idle()
        sc.write(k.staging_addr(slot, word), sc.staging[slot].words[word], expect=0)
        sc.commit(slot)
        self.job(slot)

    def parity_behind(self):
        """A flip on the bank of jobs that wait behind four held jobs: they see it at dispatch."""
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs()
        self.background(slot, k.IN_FLIGHT, send=False)
        victims = [self.job(slot, send=False) for _ in range(int(self.rng.integers(1, 3)))]
        sc.wait_cmd(victims[-1])
        sc.delay(int(self.rng.integers(0, 40)))
        bank, word = sc.admission[slot], int(self.rng.integers(0, 4))
        self.inject(slot, bank, word)
        self.events["flip on waiting jobs"] += len(victims)
        if self.rng.random() < 0.3:
            sc.abort(victims[-1].tag)
            self.events["abort of a job that sees a flip"] += 1
        sc.send()
        self.idle()
        self.inject(slot, bank, word)

    def parity_between(self):
        """A flip after dispatch and before the last beat: seen at a soft stage start."""
        sc = self.sc
        slots = [s for s in range(k.NUM_SLOTS)
                 if codes.CODES[self.layout[s]["code"]].n - self.layout[s]["shortening"] > 32]
        if not slots:
            return self.burst()
        slot = int(self.rng.choice(slots))
        self.idle()
        self.random_knobs()
        others = [s for s in self.soft_slots() if s != slot]
        for _ in range(int(self.rng.integers(0, 4)) if others else 0):
            self.job(int(self.rng.choice(others)), encode=False)
        self.count_job()
        reads = 3 if self.layout[slot]["policy"] & SOFT3 and self.rng.random() < 0.6 else 1
        image = self.decode_image(slot, reads)
        job = sc.command(self.tags(), slot, reads=reads, image=image, passes=False, send=False)
        beats = (image.codeword.size + 31) // 32
        for read in range(reads - 1):
            sc.item(job, read)
        sc.item(job, reads - 1, beats=beats - 1, tlast_at=0xFFFF)
        sc.send()
        sc.wait_input()
        bank, word = sc.admission[slot], int(self.rng.integers(0, 4))
        self.inject(slot, bank, word)
        self.events["flip between dispatch and the last beat"] += 1
        if self.rng.random() < 0.25:
            sc.abort(job.tag)
            self.events["abort of a job that sees a flip"] += 1
        sc.item(job, reads - 1, beats=1, first=False, offset=beats - 1)
        self.background(slot, int(self.rng.integers(0, 4)), send=False)
        sc.send()
        self.idle()
        self.inject(slot, bank, word)

    def parity_after_last(self):
        """A flip well after the last beat of a lone soft job, whose last stage has started."""
        sc = self.sc
        slots = self.soft_slots()
        if not slots:
            return self.burst()
        slot = int(self.rng.choice(slots))
        self.idle()
        self.random_knobs(quiet=True)
        job = self.job(slot, encode=False)
        sc.wait_input()
        sc.delay(400)
        bank, word = sc.admission[slot], int(self.rng.integers(0, 4))
        self.inject(slot, bank, word, after_last_stage=[job])
        self.events["flip after the last stage start"] += 1
        self.idle()
        self.inject(slot, bank, word)

    def abort_held(self):
        """Aborts of jobs whose passes we hold back, pending behind four others or dispatched; a
        command naming a victim's live tag is INVALID and the abort reaches only the owner."""
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs()
        if self.rng.random() < 0.5:
            self.background(slot, k.IN_FLIGHT, send=False)
        victims = [self.job(slot, send=False) for _ in range(int(self.rng.integers(1, 3)))]
        sc.wait_cmd(victims[-1])
        if self.rng.random() < 0.4:
            self.count_job()
            image = self.decode_image(slot, 1)
            sc.command(victims[0].tag, slot, image=image, send=False)
            sc.wait_cmd(sc.jobs[-1])
            self.events["command naming a live tag"] += 1
        for victim in victims:
            sc.abort(victim.tag)
            self.events["abort of a held job"] += 1
        self.background(slot, int(self.rng.integers(0, 4)), send=False)
        sc.send()

    def abort_inflight(self):
        """An abort at a random point of a job's life; the testbench judges from the ports whether
        it landed before the first presentation."""
        sc = self.sc
        self.random_knobs()
        job = self.job()
        self.background(job.slot, int(self.rng.integers(0, 4)))
        sc.wait_cmd(job)
        sc.delay(int(self.rng.integers(0, 900)))
        sc.abort(job.tag)
        self.events["abort in flight"] += 1

    def abort_same_cycle(self):
        sc = self.sc
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        self.idle()
        self.random_knobs(quiet=True)
        self.count_job()
        image = self.decode_image(slot, 1)
        sc.abort_in_admission_cycle(slot, self.tags(), image, delta=int(self.rng.integers(-2, 3)))
        self.events["abort in the admission cycle"] += 1
        self.background(slot, int(self.rng.integers(0, 4)))

    def abort_record(self):
        """A finished job held behind a completion that the host does not take, then aborted."""
        sc = self.sc
        self.idle()
        sc.hold_completions(True)
        self.job()
        victim = self.job()
        sc.wait_input()
        sc.delay(int(self.rng.integers(200, 900)))
        sc.abort(victim.tag)
        self.events["abort of a finished job"] += 1
        sc.delay(16)
        sc.hold_completions(False)

    def full_queue(self):
        """Four jobs holding an index and sixteen pending, all waiting for passes we hold back:
        STATUS is exact, some are aborted, and a slot takes a commit and a second one that waits
        for its held jobs."""
        sc = self.sc
        self.idle()
        self.random_knobs()
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        held = [self.job(slot if self.rng.random() < 0.3 else None, send=False)
                for _ in range(k.IN_FLIGHT + k.PENDING_DEPTH)]
        sc.wait_cmd(held[-1])
        sc.read_status_settled()
        self.events["full pending queue"] += 1
        for index in self.rng.choice(len(held), int(self.rng.integers(0, 4)), replace=False):
            sc.abort(held[int(index)].tag)
            self.events["abort of a held job"] += 1
        if any(job.slot == slot for job in held):
            self.restage(slot)
            sc.commit(slot)
            self.events["commit flipped at once"] += 1
            self.restage(slot)
            sc.commit(slot)
            if sc.pending[slot] is None:
                raise acftxn.ScenarioError("the second commit did not wait for the held jobs")
            sc.check_pending(slot, True)
            self.events["second commit before the drain"] += 1
            self.job(slot, send=False)
        sc.send()

    def abort_soft_queue(self):
        """Soft jobs back to back on one slot, most of them hard to decode, and an abort of one of
        the later ones while it may be loaded and waiting for its context."""
        sc = self.sc
        slots = self.soft_slots()
        if not slots:
            return self.burst()
        slot = int(self.rng.choice(slots))
        entry = self.layout[slot]
        code = entry["code"]
        self.random_knobs(quiet=True)
        jobs = []
        for _ in range(int(self.rng.integers(3, 7))):
            reads = 3 if entry["policy"] & SOFT3 and self.rng.random() < 0.6 else 1
            self.count_job()
            point = min(AWGN_POINTS[code, reads]) - 0.5
            image = sc.awgn_image(code, entry["shortening"], point, reads)
            jobs.append(sc.command(self.tags(), slot, reads=reads, image=image))
        sc.wait_cmd(jobs[-1])
        sc.delay(int(self.rng.integers(0, 1500)))
        sc.abort(jobs[int(self.rng.integers(1, len(jobs)))].tag)
        self.events["abort in a soft queue"] += 1

    def completion_hold(self):
        """cpl_ready held low while jobs pile up behind the completion port, then released."""
        sc = self.sc
        self.random_knobs()
        sc.hold_completions(True)
        for _ in range(int(self.rng.integers(5, 25))):
            self.job()
        sc.delay(int(self.rng.integers(200, 4000)))
        sc.hold_completions(False)
        self.events["completions held"] += 1

    def invalid_commands(self):
        sc = self.sc
        self.random_knobs()
        for _ in range(int(self.rng.integers(1, 4))):
            slot = int(self.rng.integers(0, k.NUM_SLOTS))
            kind = int(self.rng.integers(0, 4))
            self.count_job()
            if kind == 0:
                sc.command(self.tags(), slot, reads=2)
            elif kind == 1:
                sc.command(self.tags(), slot, reads=0)
            elif kind == 2:
                sc.command(self.tags(), slot, opcode=int(self.rng.integers(2, 4)))
            else:
                sc.command(self.tags(), slot, reads=3, opcode=k.OP_ENCODE)
            self.events["invalid command fields"] += 1
            self.job()

    def framing(self):
        """Jobs with one broken pass each (TLAST missing, early or late, a pass left out) and stray
        beats before their passes, each followed by a good job on the same slot."""
        sc = self.sc
        self.random_knobs()
        for _ in range(int(self.rng.integers(2, 8))):
            slot = int(self.rng.integers(0, k.NUM_SLOTS))
            entry = self.layout[slot]
            self.count_job()
            if self.rng.random() < 0.2:
                image = sc.encode_image(entry["code"], entry["shortening"])
                job = sc.command(self.tags(), slot, opcode=k.OP_ENCODE, image=image, passes=False, send=False)
                count = 1
            else:
                count = 3 if self.rng.random() < 0.4 else 1
                job = sc.command(self.tags(), slot, reads=count, image=self.decode_image(slot, count),
                                 passes=False, send=False)
            if self.rng.random() < 0.4:
                self.stray(job)
            broken = int(self.rng.integers(0, count))
            for read in range(count):
                if read != broken:
                    sc.item(job, read)
                    continue
                shape = self.broken_pass(job, read, count)
                self.events[f"framing {shape}"] += 1
            sc.send()
            self.job(slot)

    def broken_pass(self, job, read, count):
        sc = self.sc
        beats = sc._pass_beats(job)
        shapes = ["missing TLAST", "late"] + (["early TLAST"] if beats > 1 else []) + (
            ["pass left out"] if count > 1 else [])
        shape = str(self.rng.choice(shapes))
        if shape == "missing TLAST":
            sc.item(job, read, tlast_at=0xFFFF)
        elif shape == "late":
            extra = int(self.rng.integers(1, 4))
            sc.item(job, read, beats=beats + extra, tlast_at=beats + extra - 1 if self.rng.random() < 0.5 else 0xFFFF)
        elif shape == "early TLAST":
            sc.item(job, read, tlast_at=int(self.rng.integers(0, beats - 1)))
        return shape

    def stray(self, job):
        """Beats that no pass takes: without a first-beat flag, or a first beat naming a tag that no
        job near this one holds."""
        sc = self.sc
        beats = int(self.rng.integers(1, 4))
        if self.rng.random() < 0.5:
            sc.item(None, tag=job.tag, pass_index=0, beats=beats, first=False, image=job.image, gate=job.index)
        else:
            tag = (self.tags.next + 128) & 0xFF
            sc.item(None, tag=tag, pass_index=int(self.rng.integers(0, 3)), beats=beats, image=job.image,
                    gate=job.index)
        self.events["framing stray beats"] += 1

    def reset(self):
        """Reset in mid-traffic. A register read, a command and the first beat of its pass come in
        the first cycle after it, and the slots are programmed again."""
        sc = self.sc
        self.random_knobs()
        for _ in range(int(self.rng.integers(3, 20))):
            self.job()
        sc.delay(int(self.rng.integers(0, 2000)))
        for slot in range(k.NUM_SLOTS):
            self.layout[slot] = dict(code=RESET.code, shortening=RESET.shortening, policy=RESET.policy)
        slot = int(self.rng.integers(0, k.NUM_SLOTS))
        # The testbench reads in that cycle without a wait state, so the address stays below 0x400
        address = int(self.rng.choice([k.REG_ID, k.staging_addr(slot, 0), k.bank_addr(slot, 1, 0),
                                       k.REG_COMMIT_STATUS, k.REG_DROP_COUNT, k.live_addr(slot)]))
        cycles = 1 if self.rng.random() < 0.5 else int(self.rng.integers(2, 6))
        self.count_job()
        sc.reset(cycles=cycles, first_read=address, first_beat=True,
                 first_job_args=dict(tag=self.tags(), slot=slot, reads=1, opcode=k.OP_DECODE,
                                     image=self.decode_image(slot, 1)))
        self.events["reset in mid-traffic"] += 1
        for _ in range(int(self.rng.integers(0, 6))):
            self.job()
        self.program_all()

    def quiet_check(self):
        """Counters, histograms, live counts and the interrupt at a quiet point."""
        sc = self.sc
        self.idle()
        for slot in range(k.NUM_SLOTS):
            sc.read_counters(slot)
            sc.read(k.live_addr(slot))
        sc.read(k.REG_STATUS)
        sc.read(k.REG_COMMIT_STATUS)
        sc.read(k.REG_IRQ_STATUS)
        sc.read(k.REG_RESTART_LIMIT)
        sc.read(k.REG_CONTEXTS)
        self.read_state_all()
        sc.check_irq()
        for slot in self.tracked:
            for addr in (k.track_offset_addr(slot), k.track_accumulator_addr(slot), k.up_addr(slot)):
                sc.read(addr)
        sc.read(k.REG_TRACK_BOUND)
        sc.write(k.REG_IRQ_ENABLE, int(self.rng.integers(0, 128)))
        sc.check_irq()
        if self.rng.random() < 0.5:
            sc.write(k.REG_IRQ_STATUS, int(self.rng.integers(0, 128)))
            sc.read(k.REG_IRQ_STATUS)
            sc.check_irq()
        if self.rng.random() < 0.3:
            slot = int(self.rng.integers(0, k.NUM_SLOTS))
            sc.write(k.corrected_addr(slot), 0)
            sc.write(k.uncorrectable_addr(slot), 0)
            for index in range(k.HISTOGRAM_BINS):
                sc.write(k.histogram_addr(slot, index), 0)
        self.events["quiet check"] += 1

    def track_seed(self):
        """At a quiet point, seed a tracked slot's offset and move the bound within the reach,
        then traffic on the tracked slots."""
        sc = self.sc
        self.idle()
        slot = int(self.rng.choice(self.tracked))
        sc.write(k.REG_TRACK_BOUND, int(self.rng.integers(1, TRACK_REACH + 1)), expect=0)
        value = int(self.rng.integers(-sc.bound, sc.bound + 1))
        sc.write(k.track_offset_addr(slot), value & 0xFFFF_FFFF, expect=0)
        sc.write(k.track_offset_addr(slot), (sc.bound + 1) & 0xFFFF_FFFF, expect=1)
        sc.read(k.track_offset_addr(slot))
        sc.check_offset(slot, value)
        self.random_knobs()
        for _ in range(int(self.rng.integers(8, 30))):
            self.job(int(self.rng.choice(self.tracked)))
        self.idle()
        sc.check_offset()
        sc.write(k.REG_TRACK_BOUND, TRACK_REACH, expect=0)
        self.events["tracking seed"] += 1

    # State parity
    def soft1_slots(self):
        return [s for s in range(k.NUM_SLOTS) if self.layout[s]["policy"] & SOFT1]

    def bound_profile(self, slot):
        sc = self.sc
        return sc.gens[sc.bank_gen[slot][sc.admission[slot]]]

    def state_quiet(self):
        """Idle, then long enough for a dropped speculative line phase to end, since it still
        writes messages and bundle totals."""
        self.idle()
        self.sc.delay(200)

    def state_index(self, code, store):
        c = codes.CODES[code]
        limit = c.q + 1 if store == parity.BUNDLE else c.n
        if self.rng.random() < 0.2:
            return int(self.rng.choice([0, limit - 1]))
        return int(self.rng.integers(0, limit))

    def new_restart_limit(self):
        """RESTART_LIMIT is written at quiet points only, because a job latches it at dispatch."""
        sc = self.sc
        roll = self.rng.random()
        if roll < 0.4:
            return
        if roll < 0.5:
            sc.restart_limit(int(self.rng.integers(4, 1 << 32)), expect=1)
            self.events["RESTART_LIMIT refused"] += 1
        elif roll < 0.55:
            sc.restart_limit(int(self.rng.integers(0, 1 << 32)), strb=int(self.rng.choice([0x0, 0x2, 0xE])),
                             expect=0)
            self.events["RESTART_LIMIT without byte 0"] += 1
        else:
            value = int(self.rng.integers(0, 4))
            sc.restart_limit(value, expect=0)
            self.events[f"RESTART_LIMIT {value}"] += 1
        sc.read(k.REG_RESTART_LIMIT)

    def soft_word(self, slot, iterations):
        """An AWGN word of one read that the slot decodes in its SOFT1 stage with at least this
        many iterations."""
        entry = self.layout[slot]
        code = entry["code"]
        points = AWGN_POINTS[code, 1] + tuple(p for p in FALLBACK_POINTS if p < min(AWGN_POINTS[code, 1]))
        for point in points:
            try:
                image, _ = self.sc.pick_awgn(slot, code, entry["shortening"], point,
                                             lambda r: r.soft and r.iterations >= iterations, tries=200)
                return image
            except acftxn.ScenarioError:
                continue
        return None

    def soft_images(self, slot, context, iterations=1, lead_slot=None):
        """Words for soft jobs after idle whose last decodes in the given context: alone for
        context 0, and behind one or two that iterate long enough for it to load. The leading
        words come from lead_slot when it is given."""
        lead = slot if lead_slot is None else lead_slot
        images = [self.soft_word(lead, 4) for _ in range(context)]
        images.append(self.soft_word(slot, iterations))
        return None if None in images else images

    def soft_jobs(self, slot, images, lead_slot=None):
        """Commands for the words of soft_images. Returns the job in the wanted context."""
        sc = self.sc
        jobs = []
        for position, image in enumerate(images):
            self.count_job()
            on = slot if lead_slot is None or position == len(images) - 1 else lead_slot
            jobs.append(sc.command(self.tags(), on, image=image))
        placed = in_turn(*jobs, limit=sc.contexts_value)
        if placed.get(len(jobs) - 1) is not jobs[-1]:
            raise acftxn.ScenarioError("soft jobs after idle load in the wrong context")
        return jobs[-1]

    def contexts_for(self, slot):
        """Contexts that a soft job on the slot can be placed in after idle, since the jobs ahead
        of it need four iterations."""
        return list(range(k.CONTEXT_COUNT)) if self.bound_profile(slot).kmax >= 4 else [0]

    def read_state_all(self):
        sc = self.sc
        sc.settle_state()
        for slot in range(k.NUM_SLOTS):
            sc.read(k.state_errors_addr(slot))
        sc.read(k.REG_STATE_ERROR_LAST)
        sc.read(k.REG_IRQ_STATUS)

    def state_hit(self):
        """A next-write injection armed at a quiet point and taken by a known job, alone in
        context 0 or last of two or three in context 1 or 2, with exact counters afterwards. The
        channel ring is taken by the first load that writes the position, so a channel ring hit
        in context 1 or 2 has jobs of a shorter code ahead of it and a position past their words."""
        sc = self.sc
        slots = self.soft1_slots()
        if not slots:
            return self.burst()
        slot = int(self.rng.choice(slots))
        code = self.layout[slot]["code"]
        self.state_quiet()
        self.new_restart_limit()
        self.new_contexts()
        sc.knobs(in_gap=0, out_stall=int(self.rng.integers(0, 10)), cpl_stall=int(self.rng.integers(0, 10)))
        if self.rng.random() < 0.5:
            sc.write(k.state_errors_addr(slot), 0)
        store = int(self.rng.integers(0, 4))
        context = int(self.rng.choice(self.contexts_for(slot)))
        if context == 2 and sc.contexts_value != 3:
            sc.contexts(3, expect=0)
        lead_slot = None
        index = self.state_index(code, store)
        if store == parity.CHAN and context:
            # A job whose first stage is HARD enters the soft path only when HARD fails, behind a job
            # that starts soft and was commanded after it, so the jobs ahead start soft when this one does
            soft_first = not self.layout[slot]["policy"] & HARD
            leads = [s for s in slots if self.layout[s]["code"] < code and self.bound_profile(s).kmax >= 4
                     and not (soft_first and self.layout[s]["policy"] & HARD)]
            if not leads and code > 0:
                # A slot of a shorter code for the jobs ahead, set up at this quiet point
                lead_slot = self.other_slot(slot)
                lead_code = int(self.rng.integers(0, code))
                policy = SOFT1 | (HARD if self.rng.random() < 0.5 and not soft_first else 0)
                shortening = self.shortening(lead_code)
                self.program(lead_slot, lead_code, shortening, policy, kmax=int(self.rng.integers(4, 9)))
                leads = [lead_slot]
            if leads:
                lead_slot = int(self.rng.choice(leads))
                low = codes.CODES[self.layout[lead_slot]["code"]].n
                index = int(self.rng.integers(low, codes.CODES[code].n))
            else:
                context = 0
        images = self.soft_images(slot, context, 2 if context else 1, lead_slot=lead_slot)
        if images is None:
            self.events["state hit without a soft word"] += 1
            return self.burst()

        # The channel ring ignores the context field
        field = int(self.rng.integers(0, k.CONTEXT_COUNT)) if store == parity.CHAN else context
        injection = sc.state_inject(store, field, index, parity.NEXT_WRITE)
        job = self.soft_jobs(slot, images, lead_slot=lead_slot)
        sc.state_hit(job, injection, context=context)
        self.events[f"state hit {parity.STORE_NAMES[store]} context {context}"] += 1

        # Jobs without a soft stage beside it
        for _ in range(int(self.rng.integers(0, 4))):
            self.job(self.other_slot(slot), encode=True)
        self.state_quiet()
        sc.read_state(slot)
        sc.read(k.REG_RESTART_LIMIT)

    def state_traffic(self):
        """One STATE_INJECT write at a random point of a burst, left open to every job that can
        take it. An injection at once can reach only jobs admitted before it, and decodes stay on
        one code so that its index names a slot of every ring they move. A next-write injection
        waits for its position, so a job that surely writes it closes the episode. For the channel
        ring that is a lone job, since the first load that writes the position takes it. CONTEXTS
        writes in the burst move no result, because the injection is open to every job."""
        sc = self.sc
        slots = self.soft1_slots()
        if not slots:
            return self.burst()
        self.state_quiet()
        self.new_restart_limit()
        self.random_knobs()
        mode = int(self.rng.random() < 0.5)
        store = int(self.rng.integers(0, 4))
        flush_slot = int(self.rng.choice(slots))
        code = self.layout[flush_slot]["code"]
        context = int(self.rng.integers(0, k.CONTEXT_COUNT))
        if mode == parity.NEXT_WRITE and store != parity.CHAN and self.bound_profile(flush_slot).kmax < 4:
            context = 0
        flush_context = 0 if store == parity.CHAN else context
        index = self.state_index(code, store)
        if mode == parity.AT_ONCE:
            pool = [s for s in range(k.NUM_SLOTS) if self.layout[s]["code"] == code]
        else:
            pool = list(range(k.NUM_SLOTS))
            # The words that close the episode are drawn before the injection is armed
            flush_images = self.soft_images(flush_slot, flush_context)
            if flush_images is None:
                self.events["state flip without a soft word"] += 1
                return self.burst()

        before = self.jobs_with_contexts(pool, int(self.rng.integers(1, 12)))
        sc.delay(int(self.rng.integers(0, 1500)))
        if self.rng.random() < 0.3:
            self.refused_inject(store, index, mode)
        injection = sc.state_inject(store, context, index, mode)
        after = self.jobs_with_contexts(pool, int(self.rng.integers(0, 12)))
        name = "at once" if mode == parity.AT_ONCE else "next write"
        self.events[f"state flip {name} {parity.STORE_NAMES[store]} context {context}"] += 1

        open_to = before
        if mode == parity.NEXT_WRITE:
            self.state_quiet()
            if flush_context == 2 and sc.contexts_value != 3:
                sc.contexts(3, expect=0)
            sc.knobs(in_gap=0, out_stall=5, cpl_stall=5)
            open_to = before + after + [self.soft_jobs(flush_slot, flush_images)]
        sc.state_maybe(open_to, injection)
        self.state_quiet()
        self.read_state_all()
        sc.read(k.REG_CONTEXTS)

    def refused_inject(self, store, index, mode):
        """A STATE_INJECT write that names context 3 or sets a reserved bit beside the context
        field. It changes nothing."""
        sc = self.sc
        if self.rng.random() < 0.6:
            result = sc.state_inject(store, 3, index, mode)
            name = "context 3"
        else:
            result = sc.state_inject(store, int(self.rng.integers(0, k.CONTEXT_COUNT)), index, mode,
                                     reserved=1 << int(self.rng.choice([18, 19])))
            name = "reserved bit"
        if result is not None:
            raise acftxn.ScenarioError(f"STATE_INJECT with a {name} was accepted")
        self.events[f"STATE_INJECT refused, {name}"] += 1

    # Codeword contexts
    def contexts_write(self):
        """A CONTEXTS write of any kind: 2 or 3, a refused value or reserved bit, or without
        byte 0, which changes nothing."""
        sc = self.sc
        roll = self.rng.random()
        if roll < 0.55:
            value = int(self.rng.integers(k.CONTEXTS_MIN, k.CONTEXT_COUNT + 1))
            sc.contexts(value, expect=0)
            self.events[f"CONTEXTS {value}"] += 1
        elif roll < 0.7:
            sc.contexts(int(self.rng.integers(0, k.CONTEXTS_MIN)), expect=1)
            self.events["CONTEXTS refused, below 2"] += 1
        elif roll < 0.82:
            value = int(self.rng.integers(0, 4)) | 1 << int(self.rng.integers(2, 32))
            sc.contexts(value, expect=1)
            self.events["CONTEXTS refused, reserved bit"] += 1
        elif roll < 0.9:
            # Bytes without strobe are not looked at
            value = int(self.rng.integers(k.CONTEXTS_MIN, k.CONTEXT_COUNT + 1))
            value |= int(self.rng.integers(1, 1 << 24)) << 8
            sc.contexts(value, strb=0x1, expect=0)
            self.events["CONTEXTS with reserved bits in bytes without strobe"] += 1
        else:
            sc.contexts(int(self.rng.integers(0, 1 << 32)), strb=int(self.rng.choice([0x0, 0x2, 0x4, 0x8, 0xE])),
                        expect=0)
            self.events["CONTEXTS without byte 0"] += 1

    def new_contexts(self):
        """At a quiet point, CONTEXTS is left alone, written or read."""
        roll = self.rng.random()
        if roll < 0.4:
            return
        if roll < 0.9:
            self.contexts_write()
        self.sc.read(k.REG_CONTEXTS)

    def jobs_with_contexts(self, pool, count):
        """Jobs on the pool's slots with CONTEXTS writes between some of them."""
        jobs = []
        for _ in range(count):
            jobs.append(self.job(int(self.rng.choice(pool))))
            if self.rng.random() < 0.15:
                self.contexts_write()
        return jobs

    def contexts_traffic(self):
        """CONTEXTS written at random points of soft and hard traffic, and once timed against an
        event of one of its jobs. No injection is open, so where a job binds moves no result."""
        sc = self.sc
        slots = self.soft_slots()
        if not slots:
            return self.burst()
        self.random_knobs(quiet=self.rng.random() < 0.5)
        jobs = []
        for _ in range(int(self.rng.integers(6, 24))):
            slot = int(self.rng.choice(slots)) if self.rng.random() < 0.7 else None
            jobs.append(self.job(slot, encode=False if slot is not None else None))
            if self.rng.random() < 0.3:
                self.contexts_write()
                jobs = []
            if self.rng.random() < 0.1:
                sc.delay(int(self.rng.integers(0, 600)))
                jobs = []

        # The timed write names a job commanded after the last register access or delay, because
        # the script reaches it only after those, and an earlier job's event may be over by then
        if not jobs:
            jobs.append(self.job(int(self.rng.choice(slots)), encode=False))
        valid = [job for job in jobs if job.invalid == model.INVALID_NONE]
        if valid and self.rng.random() < 0.6:
            job = valid[int(self.rng.integers(0, len(valid)))]
            event = int(self.rng.choice([parity.AFTER_CLOSE, parity.AFTER_OUTPUT, parity.AFTER_COMPLETION]))
            value = int(self.rng.integers(k.CONTEXTS_MIN, k.CONTEXT_COUNT + 1))
            sc.contexts_at(job, event, int(self.rng.integers(1, 401)), value)
            self.events[f"CONTEXTS {value} timed"] += 1
        sc.read(k.REG_CONTEXTS)
        self.events["CONTEXTS under traffic"] += 1

    # Run
    def run(self):
        names = [name for name, _ in EPISODES]
        weights = [weight for _, weight in EPISODES]
        weights = [w / sum(weights) for w in weights]
        self.program_all()
        # Every kind once, so that a short run has them all, then by weight
        plan = [str(name) for name in self.rng.permutation(names)]
        while plan or not self.done():
            if self.since_idle > 180:
                self.idle()
            if self.rng.random() < 0.02:
                self.program_all()
            name = plan.pop() if plan else str(self.rng.choice(names, p=weights))
            self.events[f"episode {name}"] += 1
            self.same_reads = name in SAME_READS_EPISODES
            getattr(self, name)()
            self.same_reads = False
        self.quiet_check()


def random_long(sc, jobs, table_share=0.0):
    run = RandomRun(sc, jobs, table_share)
    run.run()
    return run


def mix_lines(sc, run):
    """What the run covers, from the model's side: jobs by kind and their expected results."""
    jobs = sc.jobs
    counts = collections.Counter()
    for job in jobs:
        if job.invalid == model.INVALID_COMMAND:
            counts["kind invalid fields"] += 1
            continue
        if job.invalid == model.INVALID_TAG:
            counts["kind live tag"] += 1
            continue
        counts["op " + ("ENCODE" if job.op == k.OP_ENCODE else "DECODE")] += 1
        if job.op == k.OP_DECODE:
            counts[f"reads {job.reads}"] += 1
        gens = list(job.candidates)
        profile = sc.gens[gens[0]]
        counts[f"code {CODE_NAMES[profile.code]}"] += 1
        counts["shortened" if profile.shortening else "not shortened"] += 1
        if job.op == k.OP_DECODE:
            counts[f"policy {POLICY_NAMES[profile.policy]}"] += 1
            counts[f"algorithm {k.ALGORITHM_NAMES[profile.algorithm]}"] += 1
        if len(gens) > 1:
            counts["bank set by timing"] += 1
        if job.abort_state == model.ABORT_KNOWN:
            counts["expected ABORTED"] += 1
            continue
        if job.abort_state == model.ABORT_MAYBE:
            counts["abort decided by the testbench"] += 1
        results = list(job.results.values())
        if not results:
            continue
        result = results[0]
        counts[f"expected {k.STATUS_NAMES[result.status]}"] += 1
        if result.has_data and job.op == k.OP_DECODE:
            counts[f"expected stage {gen_cases.STAGE_NAMES[result.stage]}"] += 1
            if result.soft:
                counts[f"expected soft iterations {result.iterations}"] += 1
            if result.retry:
                counts["expected retry"] += 1
    low = high = 0
    for job in jobs:
        outcomes = [result for results in job.outcomes.values() for result in results]
        if not outcomes:
            continue
        counts["state parity hit named"] += bool(job.state_reads)
        counts["state parity flip left open"] += bool(job.state_flips)
        if job.abort_state == model.ABORT_NONE:
            low += min(result.state_errors for result in outcomes)
        high += max(result.state_errors for result in outcomes)
    lines = [f"RANDOM_MIX jobs={len(jobs)}", f"RANDOM_MIX state errors counted, allowed: {low} to {high}"]
    for key in sorted(counts):
        lines.append(f"RANDOM_MIX {key}: {counts[key]}")
    for key in sorted(run.events):
        lines.append(f"RANDOM_MIX {key}: {run.events[key]}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="random_long")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=300, help="commands to issue, at least")
    parser.add_argument("--out", required=True, help="folder for the case files")
    parser.add_argument("--part-jobs", type=int, default=0,
                        help="jobs per part of the case at most (0: as many as the testbench holds)")
    parser.add_argument("--table-share", type=float, default=0.0,
                        help="probability that a programmed profile selects the table algorithm")
    args = parser.parse_args()
    sc = gen_cases.Builder(args.test, args.seed)
    run = random_long(sc, args.jobs, args.table_share)
    sc.finish()
    sizes = acftxn.write(sc, args.out, part_jobs=args.part_jobs)
    print("\n".join(mix_lines(sc, run)))
    print(f"{args.test}: {sizes['jobs']} jobs, {sizes['items']} passes, {sizes['steps']} steps "
          f"in {sizes['parts']} parts -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
