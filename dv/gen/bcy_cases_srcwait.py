# ============================================================================
# bcy_cases_srcwait.py : lane faults piled up at their sources
# ============================================================================

import bcy_cases_faults as faults
import bcy_cases_lanefault as lanefault

# The generator module, set by bcy_gen.py when it loads the cases
G = None

# Refused loads into the playing bank, each followed by a swap that the
# refusal cancels. Result pops take most of the script's time, so two
# pairs are pushed PUSH_GAP ticks apart in the free time before each pop.
# They fill the DMA queue, and the next round finds it empty again. A pop
# takes at most POP_TICKS and any other operation OP_TICKS. A group of
# pushes comes DRAIN_TICKS or more after the one before, twice the time
# that its four descriptors take to leave the queue at worst.
PAIRS = 2
PUSH_GAP = 6
REFUSED_TABLE = 5
POP_TICKS = 190
OP_TICKS = 12
GROUP_LEAD = 12
DRAIN_TICKS = 128

# Late TTL commands after the backlog's first burst, two every PACE_GAP
# ticks to the end of the flood. That is no more than the sequencer's
# turns when ten sources offer, so its owed count never climbs past what
# the burst left and stays below its limit of 248.
PACE_GAP = 20
PACE_AFTER = 300


# ============================================================================
# Flood
# ============================================================================

class SourceFlood(lanefault.LaneFlood):
    """The lane fault flood with the DMA as an eighth busy source. Its
    refused loads and cancelled swaps go in wherever the script is free of
    the readout pops and the sticky clears."""

    def backlog(self):
        first = len(self.timeline.groups)
        super().backlog()
        last = max(g[0] for g in self.timeline.groups[first:])
        self.paced(last + PACE_AFTER)
        self.refusals()

    def paced(self, tick):
        """Two late TTL commands every PACE_GAP ticks from tick on"""
        case = self.case
        channel = 0
        while tick < 16 * self.end - 200:
            ops = []
            for _ in range(2):
                self.ttl_level[channel] ^= 1
                ops.append(("TTL", dict(a=channel,
                                        b=self.ttl_level[channel])))
                channel = (channel + 1) % lanefault.BACKLOG_CHANNELS
            at = self.timeline.place(tick, 16 * self.end, ops,
                                     back=lanefault.BACKLOG_BACK)
            due = at + G.ISSUE_LATENCY - lanefault.BACKLOG_BACK + \
                lanefault.BACKLOG_DELAY
            for _, fields in ops:
                case.expect.append("ttl %d %d %d %d" % (
                    fields["a"], fields["b"], due, due))
            self.count(G.FLT_LATE_CMD, 2, len(ops))
            self.late_cmds += len(ops)
            tick = at + PACE_GAP

    def busy(self):
        """Script spans of the operations planned so far"""
        spans = []
        for tick, lines in self.case.timed:
            end = tick
            for line in lines:
                if not isinstance(line, str):
                    continue
                if line == "Q":
                    end += POP_TICKS
                elif line.startswith("X "):
                    end = max(end, int(line.split()[1])) + OP_TICKS
                else:
                    end += OP_TICKS
            spans.append((tick, end))
        return spans

    def refusals(self):
        case = self.case
        bank = case.bank_sets[-1]["bank"]
        dest = (REFUSED_TABLE << G.H["DMA_DEST_TABLE_SHIFT"]) | \
            (bank << G.H["DMA_DEST_BANK_SHIFT"])
        case.at_tick(16 * self.start - 260,
                     faults.write(G.REG_DMA_ADDR_LO, G.HOST_BASE & 0xFFFFFFFF),
                     faults.write(G.REG_DMA_ADDR_HI, G.HOST_BASE >> 32),
                     faults.write(G.REG_DMA_LENGTH, 1),
                     faults.write(G.REG_DMA_DEST, dest))

        # Load, swap, load, swap in the first free time of each round
        spans = self.busy()
        pushes = 2 * PAIRS
        groups = 0
        tick = 16 * self.start
        while tick < 16 * self.end - 200:
            lo = tick - GROUP_LEAD
            hi = tick + PUSH_GAP * (pushes - 1) + OP_TICKS
            if any(a <= hi and lo <= b for a, b in spans):
                tick += 1
                continue
            lines = []
            for n in range(pushes):
                kind = "DMA_PUSH_SWAP" if n % 2 else "DMA_PUSH_LOAD"
                lines.append(faults.write_at(
                    tick + PUSH_GAP * n, G.REG_DMA_PUSH, G.H[kind]))
            case.at_tick(lo, *lines)
            spans.append((lo, hi))
            self.count(G.H["FAULT_DMA_REFUSED"], REFUSED_TABLE, PAIRS)
            self.count(G.FLT_SWAP_CANCELLED, 0, PAIRS)
            groups += 1
            tick = hi + DRAIN_TICKS
        case.notes.append("%d groups of %d refused loads, each with a "
                          "cancelled swap" % (groups, PAIRS))


# ============================================================================
# Cases
# ============================================================================

def build_srcwait_short(case):
    """Eight lanes at rate 2 every seventh frame, each primitive posting
    OUTSIDE_GRID, SHORT_SEGMENT, ENDPOINT and LATE_START, with the DMA
    offering beside the other busy sources"""
    flood = SourceFlood(case, list(range(G.N_LANES)), 2, 28)
    return flood.build()


def build_srcwait_endpoint(case):
    """Eight lanes start a one-step primitive every fourth frame, each
    posting OUTSIDE_GRID, ENDPOINT and LATE_START, with the DMA offering
    beside the other busy sources"""
    flood = SourceFlood(case, list(range(G.N_LANES)), 1, 48)
    return flood.build()


# ============================================================================
# Registration
# ============================================================================

CASES = {
    "srcwait_short": build_srcwait_short,
    "srcwait_endpoint": build_srcwait_endpoint,
}

RANDOM_CASES = {}
