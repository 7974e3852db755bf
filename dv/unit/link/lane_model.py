"""Lane status seen by one receiver, modelled from the unit bus rules.

The model stands in for the far transmitter's lanes, the channel and the
local deskew and lane receive units. Lanes are named by the receiver's
physical numbering."""

LANES = 18
MODE_OFF, MODE_TEST, MODE_ALIGN, MODE_DATA = 0, 1, 2, 3
ERR_MAX = 0xFFFF
MARKER_DELAY = 20


def bits(mask):
    return [i for i in range(LANES) if (mask >> i) & 1]


def expected_map(good):
    """Lowest 16 good lanes, or lowest 8, or None when fewer than 8."""
    good = sorted(good)
    if len(good) >= 16:
        return good[:16]
    if len(good) >= 8:
        return good[:8]
    return None


def tx_lane_order(tx_map, reverse):
    lanes = bits(tx_map)
    return list(reversed(lanes)) if reverse else lanes


class Direction:
    def __init__(self, rng, reverse=False, dead=(), noisy=(), align_delay=(30, 90)):
        self.rng = rng
        self.reverse = reverse
        self.dead = set(dead)
        self.noisy = set(noisy)
        self.align_delay = align_delay
        self.err = [0] * LANES
        self.tx_on_cycles = 0
        self.align_count = 0
        self.align_target = rng.randint(*align_delay)
        self.last_rx = None
        self.failed_out = 0
        self.single_error_lane = rng.randrange(LANES)

    def tx_lane(self, rx_lane):
        return LANES - 1 - rx_lane if self.reverse else rx_lane

    def good_lanes(self):
        return [r for r in range(LANES) if r not in self.dead and r not in self.noisy]

    def step(self, tx_mode, rx_mode, rx_map, test_clear):
        """Advance one cycle; returns (test_err, aligned, seen, ids, failed) as ints."""
        self.tx_on_cycles = self.tx_on_cycles + 1 if tx_mode != MODE_OFF else 0
        if test_clear:
            self.err = [0] * LANES
            # one stray bit error on a good lane stays under the error limit
            self.err[self.single_error_lane] = 1
        if rx_mode == MODE_TEST:
            for r in range(LANES):
                if tx_mode != MODE_TEST or r in self.dead or r in self.noisy:
                    self.err[r] = min(ERR_MAX, self.err[r] + 1 + (r in self.noisy) * 7)

        seen = 0
        ids = 0
        if self.tx_on_cycles >= MARKER_DELAY:
            for r in range(LANES):
                if r not in self.dead:
                    seen |= 1 << r
                    ids |= self.tx_lane(r) << (5 * r)

        key = (rx_mode in (MODE_ALIGN, MODE_DATA), rx_map)
        if key != self.last_rx:
            self.align_count = 0
            self.align_target = self.rng.randint(*self.align_delay)
        self.last_rx = key
        mapped_alive = all(r not in self.dead for r in bits(rx_map)) and rx_map != 0
        if key[0] and mapped_alive:
            if tx_mode == MODE_ALIGN or (tx_mode == MODE_DATA and self.align_count >= self.align_target):
                self.align_count += 1
        else:
            self.align_count = 0
        aligned = int(key[0] and mapped_alive and self.align_count >= self.align_target)

        failed = 0
        if rx_mode == MODE_DATA:
            for r in bits(rx_map):
                if r in self.dead:
                    failed |= 1 << r
        self.failed_out = failed
        err_word = 0
        for r in range(LANES):
            err_word |= self.err[r] << (16 * r)
        return err_word, aligned, seen, ids, failed


def check_maps(tx, rx, direction):
    """The transmitter's map, reversal and width against the receiver's, lane by lane."""
    tx_map, tx_rev, tx_w8 = tx
    rx_map, rx_rev, rx_w8 = rx
    rx_lanes = bits(rx_map)
    width = 8 if rx_w8 else 16
    assert len(rx_lanes) == width, f"receiver uses {len(rx_lanes)} lanes at width {width}"
    assert tx_w8 == rx_w8, "both ends agree on the width"
    assert rx_rev == int(direction.reverse), "reversal found"
    order = tx_lane_order(tx_map, tx_rev)
    assert len(order) == width, "transmitter drives as many lanes as the receiver uses"
    for logical, t in enumerate(order):
        r = LANES - 1 - t if direction.reverse else t
        assert r == rx_lanes[logical], f"logical lane {logical}: tx lane {t} lands on {r}, receiver expects {rx_lanes[logical]}"
