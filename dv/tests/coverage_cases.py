"""Aborts of jobs that wait inside the block with nothing presented, run by gen_cases.py."""

import acftxn
from acfmodel import codes
from acftxn import constants as k
from gen_cases import HARD, SOFT1, Tags

UNCORRECTABLE = k.UNCORRECTABLE


# Finished job held behind a completion that the host does not take
def abort_waiting_record(sc):
    """A blocker job completes while cpl_ready is held low, so the output unit keeps its record.
    The victim finishes behind it and waits in the completion register of its path, hard or
    soft, where the abort reaches it. The victim must complete ABORTED after the release."""
    tags = Tags()
    sc.profile(0, 0, 0, HARD)
    sc.profile(1, 0, 0, SOFT1)
    sc.profile(2, 1, 0, HARD)
    sc.wait_idle()
    for victim_slot in (0, 1, 2):
        for delay in (200, 400, 800):
            sc.hold_completions(True)
            sc.decode(tags(), 0, 0, 0, [1])
            victim = sc.decode(tags(), victim_slot, 0 if victim_slot < 2 else 1, 0, [1])
            sc.wait_input()
            sc.delay(delay)
            sc.abort(victim.tag)
            sc.delay(16)
            sc.hold_completions(False)
            sc.wait_idle()

    # The same behind an ENCODE blocker, with output stalls
    sc.knobs(out_stall=30)
    for delay in (300, 600):
        sc.hold_completions(True)
        sc.encode(tags(), 0, 0, 0)
        victim = sc.decode(tags(), 1, 0, 0, [1])
        sc.wait_input()
        sc.delay(delay)
        sc.abort(victim.tag)
        sc.delay(16)
        sc.hold_completions(False)
        sc.wait_idle()
    sc.knobs()


# Soft job whose channel ring is loaded while the other job of its context iterates
def abort_queued_soft(sc):
    """Four (1023,813) SOFT1 jobs at Kmax 8 on words that fail every iteration, so that the
    first two iterate for about as long as the block allows and the third and fourth wait
    loaded behind them. An abort of a waiting job must free its context place and complete
    ABORTED, and the others run to UNCORRECTABLE."""
    tags = Tags()
    code = 2
    c = codes.CODES[code]
    sc.profile(3, code, 0, SOFT1, kmax=8)
    sc.wait_idle()

    def heavy_image():
        for _ in range(50):
            codeword = sc.codeword(code, 0)
            image = sc.image(codeword, [sc.pattern(c.n, c.n // 4)])
            result = sc.predict(3, image)
            if result.status == UNCORRECTABLE and result.iterations == 8:
                return image
        raise acftxn.ScenarioError(f"{sc.name}: no word that fails all 8 iterations")

    for round_index, delay in enumerate((250, 500, 900, 1400, 2000)):
        jobs = [sc.command(tags(), 3, image=heavy_image(), passes=False, send=False) for _ in range(4)]
        for job in jobs:
            sc.passes(job)
        sc.send()
        sc.wait_cmd(jobs[-1])
        sc.delay(delay)
        sc.abort(jobs[2 + round_index % 2].tag)
        sc.wait_idle()
    sc.read(k.uncorrectable_addr(3))
    sc.read(k.histogram_addr(3, 8))


CASES = {
    "abort_waiting_record": abort_waiting_record,
    "abort_queued_soft": abort_queued_soft,
}
