# =============================================================================
# stats_model.py : reference of the statistics window and outcome register
# =============================================================================

# =============================================================================
# Constants
# =============================================================================

NUM_BITS       = 32
REG_WIDTH      = 32
NUM_INPUTS     = 2
NUM_CORR       = 8
NUM_JOINTS     = 4
TAG_MOD        = 16
MASK32         = (1 << 32) - 1
MASK64         = (1 << 64) - 1
TOTAL_MAX      = (1 << 63) - 1
TOTAL_MIN      = -(1 << 63)

BASE           = 0x3100
CLEAR          = 0x00
SELECT         = 0x04
SNAPSHOT       = (0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20)
PAIR           = 0x40
JOINT          = 0x80
UNMAPPED       = (0x24, 0x3C, 0x60, 0x7C)


def set_bits(mask):
    while mask:
        low = mask & -mask
        yield low.bit_length() - 1
        mask ^= low


def pair_word(a, b, enable=1):
    return a | (b << 8) | (enable << 16)


# =============================================================================
# Outcome register
# =============================================================================


class Outcome:
    """Outcome register as the channels see it, one cycle ahead.

    cycle() takes the ownership announced for the next cycle and the results
    of this cycle, and returns the view of this cycle, which is the register
    state of the next one. A refused RDO writes its bit in its start cycle and
    a result is delivered two cycles after its write, unless another RDO owns
    the bit by then. With drop_late off, such a result is delivered anyway and
    the bit stays pending, which lets one bit take valid results in
    consecutive cycles.
    """

    def __init__(self, drop_late=True):
        self.drop_late = drop_late
        self.tag = [0] * NUM_BITS
        self.valid = self.value = self.invalid = self.pending = 0
        self.own_start = self.refuse = 0
        self.written = self.written_value = self.written_invalid = 0
        self.written_sums = {}

    def cycle(self, own_next, refuse_next, results):
        late = own_next if self.drop_late else 0
        write = self.refuse
        write_value = 0
        write_invalid = self.refuse
        taken = {}
        for result in results:
            if result is None:
                continue
            b = result["bit"]
            mask = 1 << b
            if (not self.pending & mask or result["tag"] != self.tag[b] or write & mask
                    or late & mask):
                continue
            write |= mask
            write_value |= result["value"] << b
            write_invalid |= result["invalid"] << b
            taken[b] = result["sums"]

        done = self.written & ~late
        view = {
            "valid": self.valid | done,
            "value": (self.value & ~done) | (self.written_value & done),
            "invalid": (self.invalid & ~done) | (self.written_invalid & done),
            "pending": own_next | (self.pending & ~(done & ~self.own_start)),
            "delivered": done,
            "sums": {b: sums for b, sums in self.written_sums.items() if done >> b & 1},
        }

        self.own_start = own_next
        self.refuse = refuse_next
        self.written = write
        self.written_value = write_value
        self.written_invalid = write_invalid
        self.written_sums = taken
        for b in set_bits(own_next):
            self.tag[b] = (self.tag[b] + 1) % TAG_MOD
        self.valid = view["valid"]
        self.value = view["value"]
        self.invalid = view["invalid"]
        self.pending = view["pending"]
        return view


IDLE_VIEW = {"valid": 0, "value": 0, "invalid": 0, "pending": 0, "delivered": 0, "sums": {}}


# =============================================================================
# Statistics window
# =============================================================================


class Stats:
    """Counters, sums and pair correlators of the statistics window.

    cycle() takes the outcome register of this cycle and the host request of
    this cycle, and returns the response seen in the next cycle. A read
    returns the value before this cycle's increments, a CLEAR acts before
    them, and a SELECT snapshot holds the state after them.
    """

    def __init__(self, count_width):
        self.count_max = (1 << count_width) - 1
        self.select = 0
        self.snapshot = [0] * len(SNAPSHOT)
        self.pairs = [(0, 0, 0)] * NUM_CORR
        self.fresh = [(0, 0)] * NUM_CORR
        self.saturations = 0
        self.clear()

    def clear(self):
        self.shots = [0] * NUM_BITS
        self.ones = [0] * NUM_BITS
        self.invalids = [0] * NUM_BITS
        self.sums = [[0, 0] for _ in range(NUM_BITS)]
        self.joint = [[0] * NUM_JOINTS for _ in range(NUM_CORR)]

    def count(self, value):
        return value + 1 if value < self.count_max else value

    def read(self, offset):
        """Read data of an offset, or None when nothing answers there."""
        if offset == CLEAR:
            return 0
        if offset == SELECT:
            return self.select
        if offset in SNAPSHOT:
            return self.snapshot[SNAPSHOT.index(offset)]
        if PAIR <= offset < PAIR + 4 * NUM_CORR:
            return pair_word(*self.pairs[(offset - PAIR) // 4])
        if JOINT <= offset < JOINT + 4 * NUM_JOINTS * NUM_CORR:
            index = (offset - JOINT) // 4
            return self.joint[index // NUM_JOINTS][index % NUM_JOINTS]
        return None

    def cycle(self, view, request):
        response = (0, 0)
        write = offset = wdata = 0
        clear = False
        if request is not None:
            write, offset, wdata = request
            data = self.read(offset)
            if data is not None:
                response = (1, 0 if write else data)
            else:
                write = 0

        # Host writes that act before the increments
        if write and offset == CLEAR and wdata & 1:
            clear = True
            self.clear()
        if write and offset >= JOINT:
            index = (offset - JOINT) // 4
            self.joint[index // NUM_JOINTS][index % NUM_JOINTS] = 0

        # Counters and sums per delivered bit
        delivered = view["delivered"]
        usable = view["valid"] & ~view["invalid"]
        for b in set_bits(delivered):
            mask = 1 << b
            self.shots[b] = self.count(self.shots[b])
            if view["invalid"] & mask:
                self.invalids[b] = self.count(self.invalids[b])
            if usable & mask:
                if view["value"] & mask:
                    self.ones[b] = self.count(self.ones[b])
                totals = self.sums[b]
                for q in range(2):
                    total = totals[q] + view["sums"][b][q]
                    if total > TOTAL_MAX:
                        total = TOTAL_MAX
                        self.saturations += 1
                    elif total < TOTAL_MIN:
                        total = TOTAL_MIN
                        self.saturations += 1
                    totals[q] = total

        # Correlators
        pending = view["pending"]
        for c in range(NUM_CORR):
            a, b, enable = self.pairs[c]
            if not enable:
                self.fresh[c] = (0, 0)
                continue
            fresh_a, fresh_b = self.fresh[c]
            seen_a = (fresh_a and not clear) or (delivered >> a) & 1
            seen_b = (fresh_b and not clear) or (delivered >> b) & 1
            fire = seen_a and seen_b and not (pending >> a) & 1 and not (pending >> b) & 1
            if fire and (usable >> a) & 1 and (usable >> b) & 1:
                k = 2 * ((view["value"] >> a) & 1) + ((view["value"] >> b) & 1)
                self.joint[c][k] = self.count(self.joint[c][k])
            self.fresh[c] = (0, 0) if fire else (int(bool(seen_a)), int(bool(seen_b)))

        # Host writes that act after the increments
        if write and offset == SELECT:
            self.select = wdata & (NUM_BITS - 1)
            s = self.select
            words = [self.shots[s], self.ones[s], self.invalids[s]]
            for q in range(2):
                total = self.sums[s][q] & MASK64
                words += [total & MASK32, total >> 32]
            self.snapshot = words
        elif write and PAIR <= offset < PAIR + 4 * NUM_CORR:
            c = (offset - PAIR) // 4
            self.pairs[c] = (wdata & 0x1F, (wdata >> 8) & 0x1F, (wdata >> 16) & 1)
            self.fresh[c] = (0, 0)
        return response
