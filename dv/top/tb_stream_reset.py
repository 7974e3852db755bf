"""Die a reset alone while die b's stream consumer is stalled and its receive buffers are full."""
import random

import cocotb

from abd_tb_axi import Sig
from abd_tb_det import cover, log_cover, quiet_none, start_die_clocks, wait_until
from abd_tb_env import SIDES, TbEnv, watchdog

STREAMS = 4
STREAM_BITS = 512
MASK = (1 << STREAM_BITS) - 1


class StreamCheck:
    """Stream sender on a and receiver on b, across a reset of a.

    Messages of one class that b had taken before the reset may still come
    out, in order and from the first, until the first message sent after the
    reset appears. From then on every later message must come, in order.
    """

    def __init__(self, env, seed):
        dut = env.dut
        self.env = env
        self.rng = random.Random(seed)
        self.s_valid = Sig(dut.a_s_stream_valid)
        self.s_ready = Sig(dut.a_s_stream_ready)
        self.s_data = Sig(dut.a_s_stream_data)
        self.m_valid = Sig(dut.b_m_stream_valid)
        self.m_ready = Sig(dut.b_m_stream_ready)
        self.m_data = Sig(dut.b_m_stream_data)
        self.old = [[] for _ in range(STREAMS)]
        self.new = [[] for _ in range(STREAMS)]
        self.old_head = [0] * STREAMS
        self.new_head = [0] * STREAMS
        self.driving = [None] * STREAMS
        self.sending = True
        self.after_reset = False
        self.ready = 0
        self.stalled = False

    def step(self, edge, instant):
        self.a_step()
        self.b_step()

    def a_step(self):
        if self.env.in_reset["a"]:
            self.driving = [None] * STREAMS
            self.s_valid.set(0)
            return
        ready = self.s_ready.get()
        for c in range(STREAMS):
            if self.driving[c] is not None and ready >> c & 1:
                (self.new if self.after_reset else self.old)[c].append(self.driving[c])
                self.driving[c] = None
            if self.driving[c] is None and self.sending and self.rng.random() < 0.7:
                self.driving[c] = self.rng.getrandbits(STREAM_BITS)
        word = sum(d << (STREAM_BITS * c) for c, d in enumerate(self.driving) if d is not None)
        self.s_data.set(word)
        self.s_valid.set(sum(1 << c for c in range(STREAMS) if self.driving[c] is not None))

    def b_step(self):
        valid = self.m_valid.get()
        taken = valid & self.ready
        if taken:
            data = self.m_data.get()
            for c in range(STREAMS):
                if taken >> c & 1:
                    self.deliver(c, (data >> (STREAM_BITS * c)) & MASK)
        self.ready = 0 if self.stalled else sum(1 << c for c in range(STREAMS) if self.rng.random() < 0.6)
        self.m_ready.set(self.ready)

    def deliver(self, c, message):
        new = self.new[c]
        if self.new_head[c] < len(new) and new[self.new_head[c]] == message:
            self.new_head[c] += 1
            return
        if self.new_head[c] == 0:
            old = self.old[c]
            if self.old_head[c] < len(old) and old[self.old_head[c]] == message:
                self.old_head[c] += 1
                return
        self.env._fail(f"class {c}: message out of order or never sent, after {self.old_head[c]} old and "
                       f"{self.new_head[c]} new messages")

    def new_outstanding(self):
        return sum(len(self.new[c]) - self.new_head[c] for c in range(STREAMS))


@cocotb.test()
async def stream_reset_stalled(dut):
    quiet_none()
    env = TbEnv(dut, seed=531)
    cocotb.start_soon(watchdog(env, 80000))
    check = StreamCheck(env, 531)
    start_die_clocks(env, {"a": [], "b": [check]})
    await env.start()
    await env.wait_link_up()
    await env.wait_cycles(2000)

    # Stall b's consumer until a can send no more, then reset a alone
    check.stalled = True
    await env.wait_cycles(1500)
    held = [len(check.old[c]) - check.old_head[c] for c in range(STREAMS)]
    env.log.info("b holds %s messages per class with its consumer stalled", held)
    await env.reset_die("a", cycles=24)
    check.after_reset = True
    await env.wait_link_up()
    cover(env, "stream_stalled_far_reset")

    # The stall ends and a sends again into what b has freed
    await env.wait_cycles(500)
    check.stalled = False
    await env.wait_cycles(6000)
    check.sending = False
    await wait_until(env, lambda: check.new_outstanding() == 0 and not any(check.driving), 10000,
                     "every stream message sent after the reset delivered", poll=16)
    old = [check.old_head[c] for c in range(STREAMS)]
    new = [check.new_head[c] for c in range(STREAMS)]
    env.log.info("delivered per class: %s sent before the reset, %s after", old, new)
    log_cover(env)
    assert all(n > 100 for n in new), f"too few messages after the reset: {new}"
    assert all(h > 0 for h in held), f"b's buffers were not filled: {held}"
