"""Unit tests of the downstream scheduler (gep_dss)."""

import cocotb

from dss_env import (ANNOUNCE_LEAD, BCAST, CNT_DSS_GATE_LATE, FIRST_BEAT_WAIT, REG_CAL_SHIFT,
                     REG_STATUS, REG_SWEEP_INTERVAL, SELECT_AGE, STAMP_TQ, TBL_LINKS,
                     TBL_SERVICE, TBL_SHAPING, DrrModel, DssBench, check_announcements, shaping_word,
                     val)


async def bench_up(dut, watchdog=300000):
    bench = DssBench(dut)
    await bench.start(watchdog_cycles=watchdog)
    return bench


def saturate(lengths):
    """Keep every queue four frames deep, drawing lengths from a fixed list per LLID."""
    drawn = {llid: 0 for llid in lengths}

    def feed(bench, llid):
        if llid not in lengths:
            return
        while len(bench.queues.get(llid, [])) < 4:
            bench.add(llid, lengths[llid][drawn[llid]])
            drawn[llid] += 1

    return feed


@cocotb.test()
async def test_dss_drr_order(dut):
    """DRR over saturated queues, broadcast included, matches a post-charged DRR model frame by frame."""
    bench = await bench_up(dut)
    rng = bench.rng
    quanta = {1: 1000, 2: 2000, 5: 3000, BCAST: 1500}
    for llid, quantum in quanta.items():
        await bench.shape(llid, quantum=quantum)
    lengths = {llid: [rng.randint(60, 1518) for _ in range(400)] for llid in quanta}
    feed = saturate(lengths)
    bench.feed = feed
    for llid in quanta:
        feed(bench, llid)
    await bench.wait_for(lambda: len(bench.data_out()) >= 200, 200000, "200 data frames")
    order = [llid for _, llid in bench.nonempty_sent]
    expected = DrrModel(quanta, order).run(lengths, 200)
    got = bench.data_out()[:200]
    first_diff = next((i for i, (a, b) in enumerate(zip(got, expected)) if a != b), None)
    bench.check(first_diff is None, f"served sequence departs from the model at frame {first_diff}: "
                                    f"got {got[first_diff:first_diff + 4] if first_diff is not None else ''} "
                                    f"model {expected[first_diff:first_diff + 4] if first_diff is not None else ''}")
    shares = {llid: sum(n for l, n in got if l == llid) for llid in quanta}
    total = sum(shares.values())
    bench.log.info("byte shares " + ", ".join(f"{llid:#x}: {shares[llid] / total:.3f} "
                                               f"(quantum {quanta[llid] / sum(quanta.values()):.3f})"
                                               for llid in quanta))
    for llid in quanta:
        ideal = quanta[llid] / sum(quanta.values())
        bench.check(abs(shares[llid] / total - ideal) < 0.05,
                    f"LLID {llid:#x} got {shares[llid] / total:.3f} of the bytes, quantum share {ideal:.3f}")
    bench.finish()


@cocotb.test()
async def test_dss_shaper_rates(dut):
    """Shaped LLIDs get their programmed rates, an unshaped one takes the rest."""
    bench = await bench_up(dut, watchdog=400000)
    rates = {3: 2048, 4: 5120}
    for llid, rate in rates.items():
        await bench.shape(llid, quantum=2000, rate=rate, bucket=3000)
    await bench.shape(6, quantum=2000)
    lengths = {llid: [1000] * 2000 for llid in (3, 4, 6)}
    bench.feed = saturate(lengths)
    for llid in (3, 4, 6):
        bench.feed(bench, llid)
    await bench.clocks(20000)
    mark = len(bench.out)
    tq0 = bench.tq
    await bench.clocks(150000)
    window = bench.out[mark:]
    elapsed = (bench.tq - tq0) & 0xFFFFFFFF
    for llid, rate in rates.items():
        got = sum(s.nbytes for s in window if s.kind == "data" and s.llid == llid)
        ideal = rate / 1024 * elapsed
        bench.log.info(f"LLID {llid}: {got} bytes in {elapsed} TQ, the rate allows {ideal:.0f}")
        bench.check(abs(got - ideal) <= 0.03 * ideal + 3000,
                    f"LLID {llid}: {got} bytes, the rate gives {ideal:.0f}")
    rest = sum(s.nbytes for s in window if s.kind == "data" and s.llid == 6)
    bench.check(rest > 0, "the unshaped LLID got nothing")
    bench.finish()


@cocotb.test()
async def test_dss_r8_calendar_wait(dut):
    """R8: a shaper-held LLID waits on the calendar for its debt times the inverse rate."""
    bench = await bench_up(dut)
    rate = 2048
    await bench.shape(7, quantum=4000, rate=rate, bucket=2000)
    bench.feed = saturate({7: [2000] * 100})
    bench.feed(bench, 7)
    await bench.wait_for(lambda: len(bench.data_out()) >= 10, 200000, "ten frames")
    starts = [s.start for s in bench.out if s.kind == "data"]
    gaps = [(b - a) / 5 for a, b in zip(starts[3:], starts[4:])]
    need = 2000 * 1024 / rate
    slot = 1 << 6
    bench.log.info(f"gaps between frame starts {gaps} TQ, the rate needs {need:.0f}")
    mean = sum(gaps) / len(gaps)
    bench.check(abs(mean - need) <= 0.02 * need, f"mean gap {mean:.0f} TQ, the rate needs {need:.0f}")
    for gap in gaps:
        bench.check(gap <= need + 2 * slot + 20,
                    f"a gap of {gap:.0f} TQ, the rate needs {need:.0f} and the calendar adds at most {2 * slot}")
    # Never ahead of the bucket: bytes over any run of frames fit the rate plus the bucket
    for i in range(3, len(starts)):
        for j in range(i + 1, len(starts)):
            allowed = 2000 + 2000 + rate / 1024 * (starts[j] - starts[i]) / 5
            bench.check((j - i) * 2000 <= allowed, f"frames {i} to {j} ran ahead of the shaper")
    bench.finish()


@cocotb.test()
async def test_dss_r1_append_during_service(dut):
    """R1: an LLID appended while another is in service survives that one's write-back."""
    bench = await bench_up(dut)
    quanta = {5: 5000, 9: 2000, 11: 2000}
    for llid, quantum in quanta.items():
        await bench.shape(llid, quantum=quantum)
    for _ in range(12):
        bench.add(5, 1000)
    await bench.wait_for(lambda: len(bench.data_out()) >= 2, 5000, "LLID 5 in service")
    bench.add(9, 500)
    bench.add(11, 700)
    # Software rewrites the in-service LLID's shaping entry with the same quantum
    written = shaping_word(quantum=5000, bucket=777)
    await bench.cfg(5, write=True, wdata=written, table=TBL_SHAPING)
    await bench.wait_for(lambda: len(bench.data_out()) >= 14, 40000, "every frame")
    got = bench.data_out()
    expected = DrrModel(quanta, [5, 9, 11]).run_finite({5: [1000] * 12, 9: [500], 11: [700]})
    bench.log.info(f"served {got}")
    bench.check(got == expected, f"served {got}, the model gives {expected}")
    rdata, _, _ = await bench.cfg(5, table=TBL_SHAPING)
    bench.check(rdata == written, f"the shaping entry reads {rdata:#x} after the visit, {written:#x} written")
    links9, _, _ = await bench.cfg(9, table=TBL_LINKS)
    bench.check((links9 >> 10) & 1 == 0, "LLID 9 is still listed with an empty queue")
    bench.finish()


@cocotb.test()
async def test_dss_r7_sweep(dut):
    """R7: the refresh sweep restamps idle LLIDs, so a long idle link is served at once."""
    bench = await bench_up(dut)
    await bench.cfg(REG_SWEEP_INTERVAL, write=True, wdata=4)
    await bench.shape(3, quantum=2000, rate=2048, bucket=3000)
    bench.add(3, 1500)
    bench.add(3, 1500)
    bench.add(3, 1500)
    await bench.wait_for(lambda: len(bench.data_out()) >= 3, 20000, "three frames")
    await bench.clocks(100)
    # Idle for about 2.5 x 2^30 TQ (43 s) in steps the sweep can follow
    entries = bench.llids + 1
    for step in range(5):
        bench.load_time(bench.tq + (1 << 29))
        await bench.clocks(entries * 4 * 3)
        ages = []
        for llid in (0, 3, bench.llids - 1, BCAST):
            _, _, last = await bench.service(llid)
            ages.append((bench.tq - last) & 0xFFFFFFFF)
        bench.check(all(age < (1 << 20) for age in ages), f"step {step}: entry ages {ages} TQ")
    mark = len(bench.out)
    start = bench.cycle
    bench.add(3, 1500)
    await bench.wait_for(lambda: len(bench.out) > mark, 2000, "the frame after the idle time")
    bench.log.info(f"frame after 2.5 x 2^30 TQ idle left after {bench.out[mark].start - start} cycles")
    bench.check(bench.out[mark].start - start < 40, "the idle LLID waited")
    bench.finish()


@cocotb.test()
async def test_dss_priority(dut):
    """MPCPDUs, then host frames, then data at every frame boundary, never inside a frame."""
    bench = await bench_up(dut)
    rng = bench.rng
    bench.feed = saturate({1: [rng.randint(60, 1518) for _ in range(500)]})
    bench.feed(bench, 1)
    for _ in range(30):
        await bench.clocks(rng.randint(50, 400))
        if rng.random() < 0.6:
            bench.mpcp(64, llid=1, deadline=(bench.tq + 100000) & 0xFFFFFFFF, slot=rng.randrange(256))
        if rng.random() < 0.6:
            bench.host(rng.randint(60, 300))
    await bench.wait_for(lambda: not bench.mpcp_frames and bench.mpcp_cur is None
                         and not bench.host_frames and bench.host_cur is None, 20000, "control frames")
    await bench.clocks(200)
    kinds = [s.kind for s in bench.out]
    bench.check(kinds.count("mpcp") > 5 and kinds.count("host") > 5, f"too few control frames {kinds[:10]}")
    # A control frame waits for at most the frame in progress and higher-priority frames
    rank = {"mpcp": 0, "host": 1, "data": 2}
    offers = {"mpcp": list(bench.mpcp_offers), "host": list(bench.host_offers)}
    waits = []
    for sent in bench.out:
        if sent.kind == "data":
            continue
        offered = offers[sent.kind].pop(0)
        waits.append(sent.start - offered)
        overtaken = [s for s in bench.out if offered + 1 < s.start < sent.start
                     and rank[s.kind] >= rank[sent.kind]]
        bench.check(not overtaken, f"a {sent.kind} frame offered at cycle {offered} was overtaken by "
                                   f"{[(s.kind, s.start) for s in overtaken]}")
    bench.log.info(f"control frames waited {min(waits)} to {max(waits)} cycles")
    starts = sorted(bench.out, key=lambda s: s.start)
    for a, b in zip(starts, starts[1:]):
        bench.check(a.end < b.start, f"frames overlap at cycle {b.start}")
    bench.finish()


@cocotb.test()
async def test_dss_gate_late(dut):
    """A GATE whose deadline has passed is discarded, counted and reported; one on time is sent."""
    bench = await bench_up(dut)
    bench.allow_late = True
    bench.mpcp(64, llid=12, deadline=(bench.tq - 5) & 0xFFFFFFFF, slot=77)
    await bench.clocks(80)
    bench.mpcp(64, llid=13, deadline=(bench.tq + 500) & 0xFFFFFFFF, slot=78)
    bench.mpcp(64, llid=14, deadline=None, slot=0)
    await bench.clocks(120)
    sent = [(s.kind, s.extra) for s in bench.out]
    bench.check(sent == [("mpcp", 78), ("mpcp", 0)], f"frames sent {sent}")
    bench.check([(s, l) for _, s, l in bench.gate_late] == [(77, 12)], f"gate_late {bench.gate_late}")
    bench.check([(i, l) for _, i, l in bench.cnt_events] == [(CNT_DSS_GATE_LATE, 12)],
                f"counter events {bench.cnt_events}")
    bench.check(len(bench.irqs) == 1, f"{len(bench.irqs)} IRQ_GATE_LATE pulses")
    bench.finish()


@cocotb.test()
async def test_dss_bypass_latency(dut):
    """An idle scheduler turns a non-empty message into a read request within three cycles."""
    bench = await bench_up(dut)
    worst = 0
    for llid in (2, BCAST, 2):
        mark = len(bench.requests)
        bench.add(llid, 100)
        await bench.wait_for(lambda: len(bench.requests) > mark, 100, "the read request")
        await bench.wait_for(lambda: not bench.queues[llid] and bench.serving is None, 2000, "the frame")
        sent_at = bench.nonempty_sent[-1][0]
        first_req = min(c for c in bench.req_seen if c >= sent_at)
        worst = max(worst, first_req - sent_at)
        await bench.clocks(100)
    bench.log.info(f"non-empty to read request: {worst} cycles")
    bench.check(worst <= 3, f"the bypass took {worst} cycles")
    bench.finish()


async def refill_around_end(bench, llid, offset):
    """Serve one 60-byte frame and queue the next one `offset` cycles from the first rd_done.

    A negative offset puts the second frame in the queue before the first one ends, so rd_done
    reports frames left. From 0 on the first rd_done reports the queue empty and the second frame's
    nonempty arrives `offset` cycles after it. Returns the cycles of interest."""
    marks = (len(bench.requests), len(bench.done_sent), len(bench.nonempty_sent))
    race = {}

    def refill(b):
        requests = b.requests[marks[0]:]
        if requests and "request" not in race:
            race["request"] = requests[0][0]
        if "request" in race and "added" not in race and b.cycle == race["request"] + race["lead"] + offset - 1:
            race["added"] = b.cycle
            b.add(llid, 60)

    race["lead"] = bench.lead
    bench.on_cycle.append(refill)
    bench.add(llid, 60)
    await bench.wait_for(lambda: len(bench.done_sent) >= marks[1] + 2 and bench.serving is None
                         and not bench.queues[llid], 1000, "both frames")
    await bench.clocks(40)
    bench.on_cycle.remove(refill)
    return {"requests": bench.requests[marks[0]:], "dones": bench.done_sent[marks[1]:],
            "news": bench.nonempty_sent[marks[2]:]}


@cocotb.test()
async def test_dss_queue_refills_at_frame_end(dut):
    """A queue refills around the end of its frame: no decision is lost, and the next request
    follows rd_done by one cycle, or a refill's nonempty within the bound of an ended visit."""
    bench = await bench_up(dut)
    bench.lead = 0
    worst = {}
    for llid in (3, BCAST):
        # Measure when rd_done of a lone frame comes after its request
        mark = (len(bench.requests), len(bench.done_sent))
        bench.add(llid, 60)
        await bench.wait_for(lambda: len(bench.done_sent) > mark[1], 500, "a lone frame")
        bench.lead = bench.done_sent[mark[1]][0] - bench.requests[mark[0]][0]
        await bench.clocks(40)
        for offset in range(-4, 10):
            run = await refill_around_end(bench, llid, offset)
            dones, requests, news = run["dones"], run["requests"], run["news"]
            bench.check(len(requests) == 2 and all(r[1] == llid for r in requests),
                        f"offset {offset}: requests {requests}, two for LLID {llid:#x} expected")
            bench.check([d[1:3] for d in dones[:2]] == [(llid, 60), (llid, 60)],
                        f"offset {offset}: rd_done {dones[:2]}, two frames expected")
            if len(requests) < 2 or len(dones) < 2:
                continue
            done_cycle, empty = dones[0][0], dones[0][3]
            again = requests[1][0]
            bench.check(empty == (offset >= 0), f"offset {offset}: first rd_done empty {empty}")
            if not empty:
                # The visit goes on: the next request comes in the cycle after rd_done
                bench.check(again == done_cycle + 1,
                            f"offset {offset}: next request {again - done_cycle} cycles after rd_done")
            else:
                # The visit ended: the refill is served as a new visit
                ne_cycle = news[-1][0]
                bound = max(done_cycle + 6, ne_cycle + 2)
                bench.check(again <= bound, f"offset {offset}: request {again - bound} cycles late")
            worst[offset] = again - done_cycle
            bench.log.info(f"LLID {llid:#x}, refill at {offset:+d}: rd_done empty {empty}, "
                           f"next request {again - done_cycle} cycles after it")
    served = bench.data_out()
    bench.check(len(served) == 2 * (1 + 2 * 14), f"{len(served)} data frames served")
    bench.finish()


@cocotb.test()
async def test_dss_registers(dut):
    """Registers and tables answer, refuse what they must, and keep what is written."""
    bench = await bench_up(dut)
    rdata, err, cycles = await bench.cfg(REG_STATUS)
    bench.check(not err and rdata & 1 and cycles <= 2, f"status {rdata:#x} in {cycles} cycles")
    for reg, reset in ((REG_CAL_SHIFT, 6), (REG_SWEEP_INTERVAL, 1000000)):
        rdata, _, _ = await bench.cfg(reg)
        bench.check(rdata == reset, f"register {reg} reads {rdata}, reset {reset}")
    rdata, _, cycles = await bench.cfg(4, table=TBL_SHAPING)
    bench.check(rdata == shaping_word(), f"shaping reset entry {rdata:#x}")
    bench.check(cycles <= 16, f"table read answered in {cycles} cycles")
    word = shaping_word(quantum=1234, rate=300, bucket=5000)
    await bench.cfg(BCAST, write=True, wdata=word, table=TBL_SHAPING)
    rdata, _, _ = await bench.cfg(BCAST, table=TBL_SHAPING)
    bench.check(rdata == word, f"broadcast shaping entry {rdata:#x}, wrote {word:#x}")
    for index, write, table in ((9, False, None), (4, True, TBL_SERVICE), (4, True, TBL_LINKS),
                                (bench.llids, False, TBL_SHAPING), (4, False, 7)):
        _, err, _ = await bench.cfg(index, write=write, table=table)
        bench.check(err, f"index {index} table {table} write {write} was not refused")
    bench.finish()


@cocotb.test()
async def test_dss_r4_flushed_llid(dut):
    """R4: an LLID whose queue was flushed while listed leaves at its turn and is never linked twice."""
    bench = await bench_up(dut)
    bench.feed = saturate({2: [1500] * 400})
    bench.feed(bench, 2)
    for _ in range(4):
        bench.add(8, 1500)
    await bench.wait_for(lambda: [l for l, _ in bench.data_out()].count(8) >= 2, 20000,
                         "LLID 8 through its first visit")
    links, _, _ = await bench.cfg(8, table=TBL_LINKS)
    bench.check((links >> 10) & 1 == 1, f"LLID 8 waits with links {links:#x}, listed expected")
    # The queue is flushed while LLID 8 waits in the active list
    bench.queues[8].clear()
    mark = len(bench.requests)
    await bench.wait_for(lambda: any(l == 8 for _, l in bench.requests[mark:]), 20000, "a request for 8")
    await bench.clocks(50)
    links, _, _ = await bench.cfg(8, table=TBL_LINKS)
    bench.check((links >> 10) & 1 == 0, "LLID 8 stayed listed after an empty answer")
    # The LLID is reused: one frame, one visit
    mark_out = len(bench.data_out())
    mark_req = len(bench.requests)
    bench.add(8, 400)
    await bench.wait_for(lambda: 8 in [l for l, _ in bench.data_out()[mark_out:]], 20000, "the new frame")
    await bench.clocks(3000)
    served = [l for l, _ in bench.data_out()[mark_out:]].count(8)
    asked = [l for _, l in bench.requests[mark_req:]].count(8)
    bench.check(served == 1 and asked == 1, f"the reused LLID was served {served} times, asked {asked} times")
    bench.finish()


async def idle(bench, limit=5000):
    await bench.wait_for(lambda: bench.serving is None and not bench.done_delay and not bench.reads
                         and not any(bench.queues.values()) and not bench.ne_pending,
                         limit, "an idle buffer")
    await bench.clocks(40)


async def lone_frame_lead(bench, llid, nbytes):
    """Cycles from the request of a lone frame to its rd_done."""
    mark = (len(bench.requests), len(bench.done_sent))
    bench.add(llid, nbytes)
    await bench.wait_for(lambda: len(bench.done_sent) > mark[1], 2000, "a lone frame")
    lead = bench.done_sent[mark[1]][0] - bench.requests[mark[0]][0]
    await idle(bench)
    return lead


def add_at(bench, first, lead, offset, action):
    """Run `action` so that its nonempty arrives `offset` cycles from the rd_done of the
    next request for `first`."""
    mark = len(bench.requests)
    race = {}

    def hook(b):
        requests = [r for r in b.requests[mark:] if r[1] == first]
        if requests and "request" not in race:
            race["request"] = requests[0][0]
        if "request" in race and "done" not in race and b.cycle == race["request"] + lead + offset - 1:
            race["done"] = b.cycle
            action(b)

    bench.on_cycle.append(hook)
    return hook


def first_after(entries, llid, cycle):
    return next((entry for entry in entries if entry[1] == llid and entry[0] >= cycle), None)


# Clocks between a visit's refill and its frame's start at the MAC, which can differ by this much
# from one frame to the next
SHAPER_SKEW_CLOCKS = 20


def shaper_excess(starts, rate, bucket, longest):
    """Bytes sent over every run of frames beyond what the post-charged bucket allows.

    Starting from a full bucket, the frames that start in [t_i, t_j] carry at most
    bucket + rate x (t_j - t_i) bytes, plus the frame that may take the tokens negative."""
    worst = 0
    for i in range(len(starts)):
        for j in range(i, len(starts)):
            sent = sum(nbytes for _, nbytes in starts[i:j + 1])
            elapsed = starts[j][0] - starts[i][0] + SHAPER_SKEW_CLOCKS
            allowed = bucket + rate / 1024 * elapsed / 5 + longest
            worst = max(worst, sent - allowed)
    return worst


@cocotb.test()
async def test_dss_bypass_meets_visit_end(dut):
    """A queue of another LLID that fills while an LLID is in service is prefetched at once
    and its first request is offered with the rd_done that empties the queue in service, or
    two cycles after its nonempty when that comes later."""
    bench = await bench_up(dut)
    first, second = 3, BCAST
    lead = await lone_frame_lead(bench, first, 200)
    bench.log.info(f"a 200-byte frame ends {lead} cycles after its request")
    for offset in range(-14, 7):
        marks = (len(bench.nonempty_sent), len(bench.done_sent), len(bench.requests))
        hook = add_at(bench, first, lead, offset, lambda b: b.add(second, 100))
        bench.add(first, 200)
        await bench.wait_for(lambda: len(bench.data_out()) >= 2 * (offset + 15) + 1 and idle_now(bench),
                             4000, "both frames")
        bench.on_cycle.remove(hook)
        news = [n for n in bench.nonempty_sent[marks[0]:] if n[1] == second]
        ended = [d for d in bench.done_sent[marks[1]:] if d[1] == first]
        asked = bench.requests[marks[2]:]
        bench.check(len(news) == 1 and len(ended) == 1, f"offset {offset}: nonempty {news}, rd_done {ended}")
        if len(news) != 1 or len(ended) != 1:
            continue
        nonempty, done = news[0][0], ended[0][0]
        bench.check(ended[0][3] == 1, f"offset {offset}: the first queue was not reported empty")
        # A visit that ends empty leaves in its rd_done cycle and takes the list step 3 cycles
        # later, ahead of a nonempty. The stand-in takes no request in a cycle with rd_done.
        offered = next((cycle for cycle in bench.req_seen if asked and cycle > asked[0][0]), None)
        expected = max(done, nonempty + 2 + (1 if nonempty == done + 3 else 0))
        bench.check(offered == expected,
                    f"offset {offset}: request for {second:#x} offered at {offered}, rule gives "
                    f"{expected} (rd_done {done}, nonempty {nonempty})")
        bench.check([l for _, l in asked] == [first, second], f"offset {offset}: requests {asked}")
        await idle(bench)
    served = bench.data_out()[1:]
    expected = [(first, 200), (second, 100)] * 21
    bench.check(served == expected, f"served {served[:6]}..., {len(served)} frames")
    bench.finish()


def idle_now(bench):
    return bench.serving is None and not bench.done_delay and not bench.reads \
        and not any(bench.queues.values()) and not bench.ne_pending


@cocotb.test()
async def test_dss_bypass_meets_own_write_back(dut):
    """An LLID whose visit just ended refills while another LLID is in service. It is
    prefetched again before its write-back has landed, and its next visit must start from the
    written-back state, which the shaper makes visible: the post-charged bucket is never beaten."""
    bench = await bench_up(dut, watchdog=400000)
    first, second = 5, 9
    rate, bucket = 2048, 1600
    await bench.shape(second, quantum=4000, rate=rate, bucket=bucket)
    await bench.clocks(2000)
    for gap in (1, 2, 3, 4, 5, 6, 8, 10, 14):
        mark_out = len(bench.out)
        marks = (len(bench.done_sent), len(bench.requests))
        state = {}

        def hook(b):
            ends = [d for d in b.done_sent[marks[0]:] if d[1] == second]
            if ends and "refill" not in state and b.cycle == ends[0][0] + gap - 1:
                state["refill"] = b.cycle
                b.add(second, 1500)
                b.add(second, 1500)
            if not ends and "other" not in state and any(r[1] == second for r in b.requests[marks[1]:]):
                state["other"] = b.cycle
                b.add(first, 1500)

        bench.on_cycle.append(hook)
        bench.add(second, 1500)
        await bench.wait_for(lambda: "refill" in state and idle_now(bench), 60000, "the refilled frames")
        bench.on_cycle.remove(hook)
        window = [s for s in bench.out[mark_out:] if s.kind == "data"]
        order = [s.llid for s in window]
        bench.check(order == [second, first, second, second], f"gap {gap}: served {order}")
        starts = [(s.start, s.nbytes) for s in window if s.llid == second]
        excess = shaper_excess(starts, rate, bucket, 1500)
        bench.log.info(f"gap {gap}: LLID {second} frames start at {[c for c, _ in starts]}, "
                       f"worst excess over the bucket {excess:.0f} bytes")
        bench.check(excess <= 0, f"gap {gap}: LLID {second} sent {excess:.0f} bytes beyond its shaper")
        # Refill the bucket before the next round
        await bench.clocks(5 * bucket * 1024 // rate + 200)
    bench.finish()


@cocotb.test()
async def test_dss_bypass_meets_shaper_block(dut):
    """The LLID in service runs out of tokens while another waits in the prefetch slot: the
    waiting LLID follows at once and the blocked one keeps its rate. An LLID that left in debt
    is never bypassed past its shaper."""
    bench = await bench_up(dut, watchdog=400000)
    shaped, other, debtor = 4, 6, 12
    rate, bucket = 2048, 1000
    await bench.shape(shaped, quantum=20000, rate=rate, bucket=bucket)
    await bench.shape(debtor, quantum=20000, rate=rate, bucket=500)
    await bench.clocks(2000)
    lead = await lone_frame_lead(bench, other, 200)
    await bench.clocks(5 * bucket * 1024 // rate + 200)

    # The shaped LLID's first frame empties its bucket while the other LLID fills
    mark_out = len(bench.out)
    marks = (len(bench.nonempty_sent), len(bench.done_sent), len(bench.requests))
    for _ in range(3):
        bench.add(shaped, 1200)
    shaped_lead = lead + (1200 - 200) // 4
    hook = add_at(bench, shaped, shaped_lead, -6, lambda b: b.add(other, 200))
    await bench.wait_for(lambda: idle_now(bench), 60000, "the shaped frames")
    bench.on_cycle.remove(hook)
    ended = [d for d in bench.done_sent[marks[1]:] if d[1] == shaped]
    news = [n for n in bench.nonempty_sent[marks[0]:] if n[1] == other]
    request = first_after(bench.requests[marks[2]:], other, 0)
    bench.check(bool(ended) and len(news) == 1 and request is not None,
                f"rd_done {ended}, nonempty {news}, request {request}")
    if ended and news and request:
        expected = max(ended[0][0] + 1, news[0][0] + 2)
        bench.check(ended[0][3] == 0, "the shaped queue was reported empty after its first frame")
        bench.check(request[0] == expected, f"request for {other} at {request[0]}, rule gives {expected}")
    window = [s for s in bench.out[mark_out:] if s.kind == "data"]
    bench.check([s.llid for s in window] == [shaped, other, shaped, shaped],
                f"served {[s.llid for s in window]}")
    starts = [(s.start, s.nbytes) for s in window if s.llid == shaped]
    excess = shaper_excess(starts, rate, bucket, 1200)
    bench.log.info(f"shaped LLID frames start at {[c for c, _ in starts]}, excess {excess:.0f} bytes")
    bench.check(excess <= 0, f"the shaped LLID sent {excess:.0f} bytes beyond its shaper")

    # An LLID that left its last visit in debt refills while another LLID is in service
    await bench.clocks(2000)
    mark_out = len(bench.out)
    marks = (len(bench.done_sent),)
    state = {}

    def refill(b):
        ends = [d for d in b.done_sent[marks[0]:] if d[1] == debtor]
        if ends and "refill" not in state and b.cycle == ends[0][0] + 10:
            state["refill"] = b.cycle
            b.add(other, 1500)
            b.add(debtor, 1500)

    bench.on_cycle.append(refill)
    bench.add(debtor, 1500)
    await bench.wait_for(lambda: "refill" in state and idle_now(bench), 60000, "the debtor's frames")
    bench.on_cycle.remove(refill)
    window = [s for s in bench.out[mark_out:] if s.kind == "data"]
    starts = [(s.start, s.nbytes) for s in window if s.llid == debtor]
    excess = shaper_excess(starts, rate, 500, 1500)
    bench.log.info(f"debtor frames start at {[c for c, _ in starts]}, excess {excess:.0f} bytes")
    bench.check(len(starts) == 2 and excess <= 0,
                f"the LLID in debt sent {excess:.0f} bytes beyond its shaper, {len(starts)} frames")
    bench.finish()


@cocotb.test()
async def test_dss_bypass_meets_retirement(dut):
    """A prefetched LLID whose queue is flushed before its request is asked once, answered
    empty, leaves, and is served once when it is reused; the LLID in service is not disturbed."""
    bench = await bench_up(dut)
    first, retired = 2, 8
    lead = await lone_frame_lead(bench, first, 400)
    mark_out = len(bench.out)
    marks = (len(bench.requests), len(bench.done_sent), len(bench.announcements))

    def flush_later(b):
        b.add(retired, 300)
        b.on_cycle.append(flush)

    def flush(b):
        if b.nonempty_sent and b.nonempty_sent[-1][1] == retired and b.cycle >= b.nonempty_sent[-1][0] + 4:
            b.queues[retired].clear()
            b.on_cycle.remove(flush)

    hook = add_at(bench, first, lead, -20, flush_later)
    bench.add(first, 400)
    bench.add(first, 400)
    await bench.wait_for(lambda: idle_now(bench) and len(bench.done_sent) >= marks[1] + 3, 5000,
                         "the frames and the empty answer")
    bench.on_cycle.remove(hook)
    await bench.clocks(50)
    asked = bench.requests[marks[0]:]
    dones = bench.done_sent[marks[1]:]
    bench.check([l for _, l in asked] == [first, first, retired], f"requests {asked}")
    bench.check([(l, n, e) for _, l, n, e in dones] == [(first, 400, 0), (first, 400, 1), (retired, 0, 1)],
                f"rd_done {dones}")
    bench.check([l for l, _ in bench.data_out()[len(bench.data_out()) - 2:]] == [first, first],
                "the LLID in service lost a frame")
    links, _, _ = await bench.cfg(retired, table=TBL_LINKS)
    bench.check((links >> 10) & 1 == 0, f"the flushed LLID stayed listed, links {links:#x}")
    announced = bench.announcements[marks[2]:]
    bench.check(announced == asked, f"announcements {announced}, requests {asked}")

    # Reuse: one frame, one request, one visit
    mark_req = len(bench.requests)
    mark_out = len(bench.data_out())
    bench.add(retired, 300)
    await bench.wait_for(lambda: idle_now(bench), 3000, "the reused LLID's frame")
    await bench.clocks(500)
    bench.check([l for _, l in bench.requests[mark_req:]] == [retired],
                f"requests after reuse {bench.requests[mark_req:]}")
    bench.check(bench.data_out()[mark_out:] == [(retired, 300)], f"served {bench.data_out()[mark_out:]}")
    bench.finish()


@cocotb.test()
async def test_dss_crypt_announce(dut):
    """Every data frame is announced in the cycle its read request is taken, and again only where
    a control frame passed it; gep_crypt pairs every data frame with a live announcement of its
    LLID at the lead; MPCPDUs and host frames are not announced, and only data beats carry the
    data flag."""
    bench = await bench_up(dut)
    bench.tracing = True
    rng = bench.rng
    bench.mac_ready_prob = 0.7
    llids = (1, 7, BCAST)
    for _ in range(40):
        await bench.clocks(rng.randint(0, 120))
        for _ in range(rng.randint(1, 3)):
            bench.add(rng.choice(llids), rng.randint(60, 600))
        if rng.random() < 0.4:
            bench.mpcp(64, llid=1, deadline=(bench.tq + 100000) & 0xFFFFFFFF, slot=rng.randrange(256))
        if rng.random() < 0.4:
            bench.host(rng.randint(60, 200))
    await bench.wait_for(lambda: idle_now(bench) and not bench.mpcp_frames and bench.mpcp_cur is None
                         and not bench.host_frames and bench.host_cur is None, 100000, "all frames")
    await bench.clocks(100)
    data = [s for s in bench.out if s.kind == "data"]
    control = [s for s in bench.out if s.kind != "data"]
    bench.log.info(f"{len(data)} data frames, {len(control)} control frames, "
                   f"{len(bench.announcements)} announcements, {len(bench.cancels)} cancels")
    bench.check(len(control) > 10, f"only {len(control)} control frames")
    request_cycles = {cycle for cycle, _ in bench.requests}
    first = [entry for entry in bench.announcements if entry[0] in request_cycles]
    bench.check(first == bench.requests,
                f"announcements differ from the taken requests: first "
                f"{next(((a, r) for a, r in zip(first, bench.requests) if a != r), None)}, "
                f"{len(first)} against {len(bench.requests)}")
    model = check_announcements(bench)
    bench.check(model.causes["start"] > 0, "no control frame passed an announced frame")
    bad_data = [s.start for s in data if set(s.data_flags) != {1}]
    bad_control = [(s.kind, s.start) for s in control if set(s.data_flags) != {0}]
    bench.check(not bad_data, f"data frames without the data flag on every beat at {bad_data[:5]}")
    bench.check(not bad_control, f"control frames with the data flag at {bad_control[:5]}")
    bench.finish()


async def deficit_watch(bench, llids, until, limit, what):
    """Read the deficits of `llids` from the service table until `until()` holds; return the lowest
    and highest reading of each."""
    seen = {llid: [] for llid in llids}
    for _ in range(limit):
        if until():
            break
        for llid in llids:
            deficit, _, _ = await bench.service(llid)
            seen[llid].append(deficit)
    else:
        raise AssertionError(f"timed out waiting for {what}")
    return {llid: (min(values), max(values)) for llid, values in seen.items()}


async def drr_shares(bench, quanta, lengths, count):
    """Serve saturated queues, and check the frame order against the model and every deficit read
    against the bound of one frame of debt and one quantum of credit."""
    for llid, quantum in quanta.items():
        await bench.shape(llid, quantum=quantum)
    bench.feed = saturate(lengths)
    for llid in quanta:
        bench.feed(bench, llid)
    ranges = await deficit_watch(bench, list(quanta), lambda: len(bench.data_out()) >= count, 2000,
                                 f"{count} data frames")
    order = [llid for _, llid in bench.nonempty_sent]
    expected = DrrModel(quanta, order).run(lengths, count)
    got = bench.data_out()[:count]
    first_diff = next((i for i, (a, b) in enumerate(zip(got, expected)) if a != b), None)
    bench.check(first_diff is None, f"served sequence departs from the model at frame {first_diff}: "
                                    f"got {got[first_diff:first_diff + 4] if first_diff is not None else ''} "
                                    f"model {expected[first_diff:first_diff + 4] if first_diff is not None else ''}")
    shares = {llid: sum(n for l, n in got if l == llid) for llid in quanta}
    bench.log.info(f"bytes in {count} frames {shares}, deficit ranges read {ranges}")
    for llid, (low, high) in ranges.items():
        longest = max(lengths[llid])
        bench.check(-longest < low and high <= max(quanta[llid], 1),
                    f"LLID {llid:#x} deficit read from {low} to {high}, the bound is "
                    f"{-longest + 1} to {max(quanta[llid], 1)}")
    return shares


@cocotb.test()
async def test_dss_drr_quantum_zero(dut):
    """A quantum of 0 against 1: a visit in debt sends nothing, so both get the same bytes."""
    bench = await bench_up(dut)
    quanta = {1: 0, 2: 1}
    lengths = {1: [240] * 200, 2: [14] * 2000}
    shares = await drr_shares(bench, quanta, lengths, 60)
    # Each turn gives both one byte, so they differ by at most one frame of either
    bench.check(abs(shares[1] - shares[2]) <= 240 + 14, f"bytes {shares} with quanta 0 and 1")
    bench.finish()


@cocotb.test()
async def test_dss_drr_quantum_below_frame(dut):
    """Quanta of 100 and 400 with frames of 600 to 1,000 bytes share the bytes 1 to 4."""
    bench = await bench_up(dut)
    rng = bench.rng
    quanta = {3: 100, BCAST: 400}
    lengths = {llid: [rng.randint(600, 1000) for _ in range(200)] for llid in quanta}
    shares = await drr_shares(bench, quanta, lengths, 50)
    total = sum(shares.values())
    bench.log.info(f"byte share of the quantum 100 LLID {shares[3] / total:.3f}, quantum share 0.200")
    bench.check(abs(shares[3] / total - 0.2) < 0.05, f"byte shares {shares}, quanta 100 and 400")
    bench.finish()


def visit_timing(bench, model, marks, label):
    """Check that every frame the model serves inside a visit, after that visit's first, is
    requested in the cycle after the rd_done of the frame before; return those request gaps."""
    # Pair each read with its answer, and keep the reads that found a frame
    reads = [(request[0], done[0]) for request, done in zip(bench.requests[marks[0]:], bench.done_sent[marks[1]:])
             if done[2] > 0]
    gaps = []
    for index, follows in enumerate(model.continues()):
        if not follows or index >= len(reads):
            continue
        gap = reads[index][0] - reads[index - 1][1]
        gaps.append(gap)
        bench.check(gap == 1, f"{label}: frame {index} requested {gap} cycles after the rd_done before it")
    return gaps


@cocotb.test()
async def test_dss_drr_lone_queue(dut):
    """A lone backlogged LLID whose quantum is below its frames sends them back to back, each
    requested in the cycle after the rd_done of the frame before, at quanta 3, 33 and 0."""
    bench = await bench_up(dut)
    for llid, quantum, nbytes in ((3, 3, 1681), (BCAST, 33, 1042), (6, 0, 1518)):
        await bench.shape(llid, quantum=quantum)
        model = DrrModel({llid: quantum}, [llid])
        expected = model.run_finite({llid: [nbytes] * 24})
        marks = (len(bench.requests), len(bench.done_sent), len(bench.out))
        bench.log.info(f"LLID {llid:#x}: quantum {quantum}, 24 frames of {nbytes} bytes")
        for _ in range(24):
            bench.add(llid, nbytes)
        await idle(bench, limit=60000)

        # Order and visits against the model
        window = [s for s in bench.out[marks[2]:] if s.kind == "data"]
        got = [(s.llid, s.nbytes) for s in window]
        bench.check(got == expected, f"LLID {llid:#x}: served {len(got)} frames, the model gives {len(expected)}")
        bench.check(len(model.visits) == 1, f"LLID {llid:#x}: the model took {len(model.visits)} visits")
        gaps = visit_timing(bench, model, marks, f"LLID {llid:#x}")
        mac_gaps = [b.start - a.end - 1 for a, b in zip(window, window[1:])]
        busy = sum((s.nbytes + 3) // 4 for s in window) / (window[-1].end - window[0].start + 1)
        bench.log.info(f"LLID {llid:#x}: rd_done to next request {min(gaps)} to {max(gaps)} cycles, "
                       f"idle clocks between frames at the MAC {min(mac_gaps)} to {max(mac_gaps)}, "
                       f"MAC side {100 * busy:.0f} % busy")

        # The queue emptied, so the LLID left with its deficit cleared
        deficit, _, _ = await bench.service(llid)
        links, _, _ = await bench.cfg(llid, table=TBL_LINKS)
        bench.check(deficit == 0 and (links >> 10) & 1 == 0,
                    f"LLID {llid:#x}: deficit {deficit}, links {links:#x} after the queue emptied")
    bench.finish()


@cocotb.test()
async def test_dss_drr_left_alone_in_debt(dut):
    """An LLID in debt is left alone when the other LLID's queue empties or is flushed. It is taken
    into service as an LLID without debt would be, in the cycle that visit ends when it waits
    prefetched, and then sends back to back."""
    bench = await bench_up(dut)
    bench.mac_gap = 0
    first, second = 3, 9
    frames = [1042] * 6
    await bench.shape(second, quantum=2000)
    taken = {}
    # An empty list of other frames stands for one frame flushed before its read
    for others in ((500, 500), (300,), (60,), ()):
        # A quantum equal to the frame leaves no debt and serves as the reference
        for quantum in (1042, 33):
            await bench.shape(first, quantum=quantum)
            model = DrrModel({first: quantum, second: 2000}, [first, second])
            expected = model.run_finite({first: frames, second: list(others)})
            marks = (len(bench.requests), len(bench.done_sent), len(bench.out), len(bench.nonempty_sent))
            label = f"quantum {quantum}, other frames {list(others)}"

            # Queue the other LLID once the first one's first read is taken
            def join(b, mark=marks[0]):
                if len(b.requests) > mark:
                    b.on_cycle.remove(join)
                    for nbytes in others or (60,):
                        b.add(second, nbytes)
                    if not others:
                        b.on_cycle.append(flush)

            def flush(b, mark=marks[3]):
                sent = [n for n in b.nonempty_sent[mark:] if n[1] == second]
                if sent and b.cycle >= sent[0][0] + 4:
                    b.queues[second].clear()
                    b.on_cycle.remove(flush)

            bench.on_cycle.append(join)
            for nbytes in frames:
                bench.add(first, nbytes)
            await idle(bench, limit=20000)

            window = [s for s in bench.out[marks[2]:] if s.kind == "data"]
            got = [(s.llid, s.nbytes) for s in window]
            bench.check(got == expected, f"{label}: served {got}, the model gives {expected}")
            bench.check([llid for llid, _ in model.visits] == [first, second, first],
                        f"{label}: the model took visits {model.visits}")
            visit_timing(bench, model, marks, label)

            # The first LLID's next request after the other LLID's emptying rd_done
            emptied = next((d[0] for d in bench.done_sent[marks[1]:] if d[1] == second and d[3]), None)
            offered = next((cycle for cycle in bench.req_seen if emptied is not None and cycle >= emptied), None)
            bench.check(offered is not None, f"{label}: no request after the other queue emptied")
            if offered is None:
                continue
            taken[(others, quantum)] = offered - emptied
            bench.log.info(f"{label}: next request offered {offered - emptied} cycles after the "
                           f"emptying rd_done")

        # A calendar release can hold a dequeue for one cycle, so allow one cycle either way
        debt, reference = taken.get((others, 33)), taken.get((others, 1042))
        bench.check(debt is not None and reference is not None and abs(debt - reference) <= 1,
                    f"other frames {list(others)}: the LLID in debt was offered its request {debt} cycles "
                    f"after the emptying rd_done, without debt {reference}")

    # With the other visit long, the first LLID waits prefetched and is taken as that visit ends
    bench.check(taken.get(((500, 500), 33)) == 0,
                f"the prefetched LLID in debt was offered its request {taken.get(((500, 500), 33))} "
                f"cycles after the visit in service ended")
    bench.finish()


@cocotb.test()
async def test_dss_bypass_after_time_load(dut):
    """Right after local time is loaded forward or back, an idle LLID is still bypassed at once."""
    bench = await bench_up(dut)
    await bench.cfg(REG_CAL_SHIFT, write=True, wdata=6)
    worst = 0
    for step, (load, delay, llid) in enumerate([(148214, 1, BCAST), (148214, 4, 3), (-14502, 1, BCAST),
                                                (1 << 24, 2, 3), (-(1 << 30), 1, BCAST)]):
        await bench.clocks(200)
        bench.load_time(bench.tq + load)
        await bench.clocks(delay)
        mark = len(bench.requests)
        bench.add(llid, 100)
        await bench.wait_for(lambda: len(bench.requests) > mark, 5000, "the read request after a load")
        sent_at = bench.nonempty_sent[-1][0]
        first_req = min(c for c in bench.req_seen if c >= sent_at)
        bench.log.info(f"load {load:+} TQ: non-empty {sent_at - bench.loads[-1]} cycles after it, "
                       f"read request {first_req - sent_at} cycles after the non-empty")
        worst = max(worst, first_req - sent_at)
        await idle(bench)
    bench.check(worst <= 3, f"the bypass took {worst} cycles after a load")
    bench.finish()


@cocotb.test()
async def test_dss_calendar_after_time_load(dut):
    """A shaped LLID on the calendar is served after its own wait when time is loaded back or forward."""
    bench = await bench_up(dut)
    await bench.cfg(REG_CAL_SHIFT, write=True, wdata=6)
    slot = 1 << 6
    for rate, nbytes, load in [(1024, 272, -14502), (1024, 272, 148214), (8192, 1500, -14502)]:
        await bench.shape(BCAST, quantum=2000, rate=rate, bucket=0)
        inverse = -(-(1 << 18) // rate)
        wait = (nbytes + 1) * inverse / 256
        mark = (len(bench.done_sent), len(bench.requests))
        bench.add(BCAST, nbytes)
        bench.add(BCAST, nbytes)
        await bench.wait_for(lambda: len(bench.done_sent) > mark[0], 2000, "the first frame")
        refilled = bench.requests[mark[1]][0]
        await bench.clocks(int(wait * 5) // 3)
        bench.load_time(bench.tq + load)
        req_mark = len(bench.requests)
        await bench.wait_for(lambda: len(bench.requests) > req_mark, 31 * slot * 5 + 100,
                             f"the second frame after a load of {load:+} TQ")
        waited = (bench.requests[req_mark][0] - refilled) / 5
        bench.log.info(f"rate {rate}, load {load:+} TQ: second frame requested {waited:.0f} TQ after "
                       f"the first, its wait is {wait:.0f} TQ")
        # Never ahead of the shaper in real time, and within the 30 slots of the calendar
        if load < 0:
            bench.check(waited >= wait - 1, f"the frame came {waited:.0f} TQ after the first, wait {wait:.0f}")
        bench.check(waited <= 31 * slot + 20, f"the frame came {waited:.0f} TQ after the first, "
                                              f"beyond the calendar's 30 slots of {slot} TQ")
        await idle(bench)
        await bench.clocks(int(wait * 5) + 2 * slot * 5)
    bench.finish()


@cocotb.test()
async def test_dss_gate_late_in_gap(dut):
    """A GATE held by the MAC's gap past its deadline is discarded and counted; one in time is sent."""
    bench = await bench_up(dut)
    bench.allow_late = True
    bench.mac_gap = 400
    history = {}
    bench.on_cycle.append(lambda b: history.__setitem__(b.cycle, b.tq))
    offsets = list(range(170, 196, 2))
    for slot, offset in enumerate(offsets, start=1):
        mark = len(bench.out)
        bench.add(5, 2000)
        await bench.wait_for(lambda: bench.out_cur is not None and bench.out_cur.kind == "data", 2000,
                             "the data frame at the MAC")
        bench.mpcp(64, llid=9, deadline=(bench.tq + offset) & 0xFFFFFFFF, slot=slot)
        await bench.wait_for(lambda: bench.mpcp_cur is None and not bench.mpcp_frames, 2000, "the GATE")
        await bench.wait_for(lambda: bench.mac_gap_left == 0 and bench.out_cur is None, 2000, "the gap")
        bench.check(len(bench.out) > mark, "the data frame was not sent")
    sent = [slot for _, slot, _, _ in bench.gates_sent]
    discarded = [slot for _, slot, _ in bench.gate_late]
    bench.log.info(f"GATEs sent {sent}, discarded {discarded}")
    bench.check(sorted(sent + discarded) == list(range(1, len(offsets) + 1)), "a GATE was lost or doubled")
    bench.check(sent and discarded, "the deadlines did not straddle the end of the gap")
    # A discarded GATE was late in the clock it was judged
    for cycle, slot, _ in bench.gate_late:
        deadline = bench.deadlines[slot]
        judged = history[cycle - 1]
        slack = ((deadline - judged - STAMP_TQ + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
        bench.check(slack < 0, f"the GATE of slot {slot} was discarded with {slack} TQ to spare")
    bench.finish()


# Announcements to gep_crypt

async def traced(dut):
    bench = await bench_up(dut, watchdog=40000)
    bench.tracing = True
    return bench


async def request_of(bench, llid, nbytes, first_beat=None):
    """Queue one frame and return the cycle in which its read request is taken."""
    mark = len(bench.requests)
    if first_beat is not None:
        bench.first_beat_delays.append(first_beat)
    bench.add(llid, nbytes)
    await bench.wait_for(lambda: len(bench.requests) > mark, 200, f"the request of {llid:#x}")
    return bench.requests[mark][0]


async def drained(bench):
    await bench.wait_for(lambda: idle_now(bench) and not bench.mpcp_frames and bench.mpcp_cur is None
                         and not bench.host_frames and bench.host_cur is None
                         and bench.out_cur is None, 5000, "every frame")
    await bench.clocks(30)


def selections(bench):
    """Cycles in which data frames were selected: the clock before each first offer to the MAC."""
    return [cycle - 1 for cycle, data in bench.mac_shown if data]


async def passed_by(dut, kind):
    """A frame whose first beat comes late is passed by a control frame offered after its request."""
    bench = await traced(dut)
    announced = await request_of(bench, 3, 400, first_beat=8)
    if kind == "mpcp":
        bench.mpcp(64, llid=9, deadline=None, slot=0)
    else:
        bench.host(64)
    await drained(bench)
    control = next(s for s in bench.out if s.kind == kind)
    data = next(s for s in bench.out if s.kind == "data")
    again = control.end + 1
    bench.log.info(f"announced at {announced}, {kind} frame from {control.start} to {control.end}, "
                   f"data frame at {data.start}")
    bench.check(bench.cancels == [(control.start + 1, 3)],
                f"cancels {bench.cancels}, the {kind} start at {control.start} gives one at {control.start + 1}")
    bench.check(bench.announcements == [(announced, 3), (again, 3)],
                f"announcements {bench.announcements}, the rules give {[(announced, 3), (again, 3)]}")
    bench.check(selections(bench) == [again + SELECT_AGE],
                f"data selected at {selections(bench)}, the lead gives {again + SELECT_AGE}")
    bench.check(data.start + 1 - again >= ANNOUNCE_LEAD, f"Start {data.start + 1 - again} clocks after it")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_passed_by_mpcp(dut):
    """An MPCPDU that starts ahead of an announced frame cancels the announcement a clock later,
    and the frame is announced again at the next boundary and selected at the lead."""
    await passed_by(dut, "mpcp")


@cocotb.test()
async def test_dss_ann_passed_by_host(dut):
    """A host frame that starts ahead of an announced frame cancels it the same way."""
    await passed_by(dut, "host")


@cocotb.test()
async def test_dss_ann_made_while_control_waits(dut):
    """A host frame selected at a boundary waits out the MAC's gap, and the next data frame is
    announced in that wait: its start still cancels the announcement."""
    bench = await traced(dut)
    bench.mac_gap = 40
    bench.add(3, 200)
    bench.add(3, 200)
    await bench.wait_for(lambda: bench.out_cur is not None and bench.out_cur.kind == "data", 500,
                         "the first data frame")
    bench.host(64)
    await drained(bench)
    host = next(s for s in bench.out if s.kind == "host")
    host_selected = next(cycle - 1 for cycle, data in bench.mac_shown if not data)
    second = bench.requests[1][0]
    bench.log.info(f"host frame selected at {host_selected}, started at {host.start}; second data "
                   f"frame announced at {second}")
    bench.check(host_selected < second < host.start,
                f"the announcement at {second} is not inside the host frame's wait "
                f"({host_selected} to {host.start})")
    bench.check(bench.cancels == [(host.start + 1, 3)],
                f"cancels {bench.cancels}, the host start gives one at {host.start + 1}")
    bench.check([cycle for cycle, _ in bench.announcements][-1] == host.end + 1,
                f"announcements {bench.announcements}, again at {host.end + 1}")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_late_gate_discarded(dut):
    """A late GATE discarded ahead of an announced frame cancels the announcement a clock after
    its discard starts, and the frame is announced again at the boundary after the GATE."""
    bench = await traced(dut)
    bench.allow_late = True
    announced = await request_of(bench, 3, 300, first_beat=8)
    bench.mpcp(64, llid=9, deadline=(bench.tq - 5) & 0xFFFFFFFF, slot=33)
    await drained(bench)
    gate_end = next(t.cycle for t in bench.trace if t.mpcp_end)
    discard = bench.gate_late[0][0] if bench.gate_late else None
    bench.check([slot for _, slot, _ in bench.gate_late] == [33], f"GATEs discarded {bench.gate_late}")
    bench.check(discard is not None and bench.cancels == [(discard + 1, 3)],
                f"cancels {bench.cancels}, the discard starts at {discard}")
    bench.check(bench.announcements == [(announced, 3), (gate_end + 1, 3)],
                f"announcements {bench.announcements}, the boundary after the GATE is {gate_end + 1}")
    bench.check(selections(bench) == [gate_end + 1 + SELECT_AGE],
                f"data selected at {selections(bench)}, the lead after {gate_end + 1} gives "
                f"{gate_end + 1 + SELECT_AGE}")
    check_announcements(bench)
    bench.finish()


async def flushed_request(bench, llid):
    """Queue a frame and take it back once its nonempty is out, so that the read finds the queue
    empty; return the cycle of the request."""
    mark = len(bench.requests)

    def flush(b):
        if b.nonempty_sent and b.nonempty_sent[-1][1] == llid:
            b.queues[llid].clear()
            b.on_cycle.remove(flush)

    bench.on_cycle.append(flush)
    bench.add(llid, 100)
    await bench.wait_for(lambda: len(bench.requests) > mark, 200, "the request")
    return bench.requests[mark][0]


@cocotb.test()
async def test_dss_ann_empty_read(dut):
    """A read answered with 0 bytes cancels its announcement in the clock of that rd_done."""
    bench = await traced(dut)
    bench.empty_delay = 8
    announced = await flushed_request(bench, 5)
    await drained(bench)
    answer = next(cycle for cycle, llid, nbytes, _ in bench.done_sent if llid == 5 and nbytes == 0)
    bench.check(bench.announcements == [(announced, 5)], f"announcements {bench.announcements}")
    bench.check(bench.cancels == [(answer, 5)], f"cancels {bench.cancels}, the empty read is at {answer}")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_empty_read_after_cancel(dut):
    """An empty read whose announcement a control frame start or the first-beat timeout has
    already cancelled gives no second cancel and no new announcement."""
    bench = await traced(dut)

    # A control frame starts right after the announcement
    bench.empty_delay = 8
    announced = await flushed_request(bench, 5)
    bench.mpcp(64, llid=9, deadline=None, slot=0)
    await drained(bench)
    start = next(s.start for s in bench.out if s.kind == "mpcp")
    answer = next(cycle for cycle, llid, nbytes, _ in bench.done_sent if nbytes == 0)
    bench.log.info(f"announced at {announced}, MPCPDU start at {start}, empty read at {answer}")
    bench.check(start + 1 < answer, "the MPCPDU did not start before the empty read")
    bench.check(bench.cancels == [(start + 1, 5)], f"cancels {bench.cancels}, one at {start + 1} only")
    bench.check(bench.announcements == [(announced, 5)], f"announcements {bench.announcements}")

    # The first beat times out before the empty answer
    bench.empty_delay = FIRST_BEAT_WAIT + 4
    marks = (len(bench.cancels), len(bench.announcements))
    announced = await flushed_request(bench, 6)
    await drained(bench)
    bench.check(bench.cancels[marks[0]:] == [(announced + FIRST_BEAT_WAIT + 1, 6)],
                f"cancels {bench.cancels[marks[0]:]}, the timeout gives one at "
                f"{announced + FIRST_BEAT_WAIT + 1}")
    bench.check(bench.announcements[marks[1]:] == [(announced, 6)],
                f"announcements {bench.announcements[marks[1]:]}")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_first_beat_timeout(dut):
    """A first beat offered 16 clocks after the announcement keeps it; one offered later finds it
    cancelled in the 17th clock, and the frame is announced again with the beat and selected at
    the lead."""
    bench = await traced(dut)
    for delay in (FIRST_BEAT_WAIT, FIRST_BEAT_WAIT + 1, 30):
        marks = (len(bench.cancels), len(bench.announcements), len(selections(bench)))
        announced = await request_of(bench, 3, 200, first_beat=delay)
        await drained(bench)
        offered = announced + delay
        if delay <= FIRST_BEAT_WAIT:
            cancels, announcements, selected = [], [(announced, 3)], [offered]
        else:
            cancels = [(announced + FIRST_BEAT_WAIT + 1, 3)]
            announcements = [(announced, 3), (offered, 3)]
            selected = [offered + SELECT_AGE]
        bench.log.info(f"first beat {delay} clocks after the announcement: cancels "
                       f"{bench.cancels[marks[0]:]}, announcements {bench.announcements[marks[1]:]}")
        bench.check(bench.cancels[marks[0]:] == cancels, f"delay {delay}: cancels "
                                                         f"{bench.cancels[marks[0]:]}, the rules give {cancels}")
        bench.check(bench.announcements[marks[1]:] == announcements,
                    f"delay {delay}: announcements {bench.announcements[marks[1]:]}, the rules give {announcements}")
        bench.check(selections(bench)[marks[2]:] == selected,
                    f"delay {delay}: selected at {selections(bench)[marks[2]:]}, the rules give {selected}")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_lead_after_again(dut):
    """A frame announced again behind a host frame and a discarded GATE, with the MAC ready at
    once, starts at gep_crypt exactly the lead after its new announcement."""
    bench = await traced(dut)
    bench.allow_late = True
    await request_of(bench, 3, 300, first_beat=10)
    bench.host(64)
    await bench.wait_for(lambda: bench.out_cur is not None and bench.out_cur.kind == "host", 200,
                         "the host frame")
    bench.mpcp(64, llid=9, deadline=(bench.tq - 5) & 0xFFFFFFFF, slot=44)
    await drained(bench)
    gate_end = next(t.cycle for t in bench.trace if t.mpcp_end)
    data = next(s for s in bench.out if s.kind == "data")
    again = bench.announcements[-1][0]
    bench.log.info(f"GATE discarded until {gate_end}, announced again at {again}, data sof at {data.start}")
    bench.check(len(bench.gate_late) == 1 and len(bench.cancels) == 1,
                f"{len(bench.gate_late)} GATEs discarded, cancels {bench.cancels}")
    bench.check(again == gate_end + 1, f"announced again at {again}, the boundary is {gate_end + 1}")
    # The Start word reaches gep_crypt a clock after the sof handshake
    bench.check(data.start + 1 - again == ANNOUNCE_LEAD,
                f"Start word at gep_crypt {data.start + 1 - again} clocks after the announcement, "
                f"{ANNOUNCE_LEAD} expected with the MAC ready")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_short_frames_done_first(dut):
    """Short frames whose rd_done comes before they are selected, behind a long host frame: no
    request is taken until the frame requested before it is selected."""
    bench = await traced(dut)
    bench.done_after = 10
    bench.host(600)
    await bench.wait_for(lambda: bench.out_cur is not None and bench.out_cur.kind == "host", 200,
                         "the host frame")
    for _ in range(4):
        bench.add(4, 64)
    await drained(bench)
    requests = [cycle for cycle, _ in bench.requests]
    selected = selections(bench)
    early = [(request, before) for request, before in zip(requests[1:], selected) if request <= before]
    bench.log.info(f"requests at {requests}, selections at {selected}, rd_done at "
                   f"{[cycle for cycle, *_ in bench.done_sent]}")
    bench.check(len(selected) == 4 and bench.data_out() == [(4, 64)] * 4, f"served {bench.data_out()}")
    bench.check(not early, f"requests taken before the frame ahead was selected: {early}")
    check_announcements(bench)
    bench.finish()


@cocotb.test()
async def test_dss_ann_timing_without_control(dut):
    """With no control frames every announcement is its request's, nothing is cancelled, and a
    data frame is selected at the first boundary at which its first beat is offered."""
    bench = await traced(dut)
    rng = bench.rng
    bench.mac_ready_prob = 0.7
    for _ in range(30):
        bench.first_beat_delays.append(rng.randint(3, FIRST_BEAT_WAIT))
        bench.add(rng.choice((1, 7, BCAST)), rng.randint(60, 400))
        await bench.clocks(rng.randint(0, 60))
    await drained(bench)
    bench.check(bench.announcements == bench.requests, "announcements differ from the requests")
    bench.check(bench.cancels == [], f"cancels {bench.cancels[:4]} with no control frame")
    offers = [t.cycle for t, before in zip(bench.trace[1:], bench.trace) if t.first_beat and not before.first_beat]
    ends = [t.cycle for t in bench.trace if t.data_end]
    expected = []
    for index, offer in enumerate(offers):
        expected.append(max(offer, ends[index - 1] + 1) if index else offer)
    bench.check(selections(bench) == expected,
                f"selections depart from the first boundary with a first beat: "
                f"{next(((a, b) for a, b in zip(selections(bench), expected) if a != b), None)}")
    bench.log.info(f"{len(expected)} data frames selected at the first boundary with their first beat")
    check_announcements(bench)
    bench.finish()
