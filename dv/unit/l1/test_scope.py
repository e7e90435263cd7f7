"""Directed tests of the scope engine in the L1 tile.

Every test runs on the environment of test_l1, whose model checks the epoch of
each store, and checks each release and far acquire against the older
requests of its warp when it completes.
"""

import cocotb

from test_l1 import (N_WARP, OP_LOAD, SCOPE_DEVICE, SCOPE_SYSTEM, SCOPE_WG, SEM_ACQ_REL,
                     SEM_ACQUIRE, SEM_RELEASE, Request, bank_of, fills_for, start)

FENCE_TARGET = 4


def lines_in_bank(bank, count, base=0x100):
    found = []
    laddr = base
    while len(found) < count:
        if bank_of(laddr) == bank:
            found.append(laddr)
        laddr += 1
    return found


def key(env, warp):
    return env.free_key(warp=warp % N_WARP)


def other_warp(warp):
    """A warp other than warp 0, folded into the warps of the build."""
    return warp if warp < N_WARP else 1 + warp % (N_WARP - 1)


def fence_latency(fence, stores):
    """Cycles to the fence response from the later of its acceptance and its
    last older acknowledgment."""
    return fence.done - max([fence.accepted] + [store.done for store in stores])


@cocotb.test()
async def test_epochs_and_fences(dut):
    env = await start(dut, latency=(15, 40))
    rng = env.rng
    warps = (3, 4)
    for _ in range(6):
        for warp in warps:
            for _ in range(rng.randrange(1, 4)):
                bank = rng.randrange(4)
                env.store(rng.choice(lines_in_bank(bank, 8)), 0b0001, key=key(env, warp))
            env.load(rng.choice(lines_in_bank(rng.randrange(4), 8)), 0b0011,
                     scope=rng.choice([SCOPE_WG, SCOPE_DEVICE]), key=key(env, warp))
            scope = rng.choice([SCOPE_WG, SCOPE_DEVICE, SCOPE_SYSTEM])
            if rng.random() < 0.5:
                env.fence(rng.choice([SEM_RELEASE, SEM_ACQ_REL]), scope=scope, key=key(env, warp))
            else:
                env.store(0x9000 + warp, 0b1000, sem=SEM_RELEASE, scope=scope, key=key(env, warp))
    await env.run()
    flips = sum(1 for warp in warps for req in env.history[warp] if req.release)
    assert flips == 12, f"expected 12 releases, saw {flips}"


@cocotb.test()
async def test_release_behind_stuck_store(dut):
    """A store-release and a release fence wait for stores stuck in front of a held
    bank, while younger stores of the store-release warp keep flowing."""
    env = await start(dut, latency=(8, 12))
    stuck_line, flag_line = lines_in_bank(0, 2)[0], lines_in_bank(1, 1)[0]
    young_lines = lines_in_bank(2, 6) + lines_in_bank(3, 6)
    env.hold_bank(0)

    stuck = env.store(stuck_line, 0b0001, key=key(env, 5))
    release = env.store(flag_line, 0b0010, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 5))
    young = [env.store(line, 0b0100, key=key(env, 5)) for line in young_lines]
    other = env.store(stuck_line, 0b0010, key=key(env, 6))
    fence = env.fence(SEM_RELEASE, SCOPE_DEVICE, key=key(env, 6))
    await env.run(until=lambda: all(req.done for req in young), limit=2000)
    await env.run(cycles=150, until_idle=False)

    assert release.sent is None, "store-release issued before its older store was acknowledged"
    assert fence.done is None, "release fence answered before its older store was acknowledged"
    assert all(req.sent < env.cycle for req in young), "younger stores did not flow"

    env.free_bank(0)
    await env.run()
    assert release.sent > stuck.done
    assert fence.done > other.done
    latency = fence_latency(fence, [other])
    assert latency <= FENCE_TARGET, f"fence latency {latency}"

    waited = max(fence.done - fence.accepted, release.sent - release.accepted)
    dut._log.info("longest release wait reported %d, measured at the ports %d",
                  env.release_wait_max, waited)
    assert waited - 8 <= env.release_wait_max <= waited, "release wait report off"


# A wait the report must cap, longer than two laps of the cycle stamp
LONG_WAIT = 131_100
RELEASE_WAIT_CAP = (1 << 16) - 1


@cocotb.test()
async def test_release_wait_cap(dut):
    """A release fence and a store-release wait more than 131,072 cycles for
    stores held at a bank, and the release wait report reads 65,535."""
    env = await start(dut, latency=(8, 12))
    held = lines_in_bank(0, 2)
    flag = lines_in_bank(1, 1)[0]
    env.hold_bank(0)

    fence_store = env.store(held[0], 0b0001, key=key(env, 5))
    fence = env.fence(SEM_RELEASE, SCOPE_DEVICE, key=key(env, 5))
    park_store = env.store(held[1], 0b0010, key=key(env, 6))
    release = env.store(flag, 0b0001, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 6))
    await env.run(until=lambda: release.accepted is not None, limit=200)
    await env.run(cycles=LONG_WAIT, until_idle=False)
    assert fence.done is None and release.sent is None, "release completed at a held bank"

    env.free_bank(0)
    await env.run()
    assert fence.done > fence_store.done and release.sent > park_store.done
    waits = (fence.done - fence.accepted, release.sent - release.accepted)
    dut._log.info("release waits %s cycles, reported %s", waits, env.release_waits)
    assert min(waits) > LONG_WAIT
    assert len(env.release_waits) == 2, f"{len(env.release_waits)} release wait reports"
    assert all(wait == RELEASE_WAIT_CAP for wait in env.release_waits), \
        f"release waits of {waits} cycles reported as {env.release_waits}"


@cocotb.test()
async def test_load_order_by_grant(dut):
    """Releases wait for the grant of an older load stuck in front of a held bank
    (load buffering), and complete soon after it."""
    env = await start(dut, latency=(10, 10))
    held = lines_in_bank(0, 3)
    flag = lines_in_bank(1, 1)[0]
    env.hold_bank(0)

    bypass = env.load(held[0], 0b0001, scope=SCOPE_DEVICE, key=key(env, 7))
    fence = env.fence(SEM_RELEASE, SCOPE_WG, key=key(env, 7))
    miss = env.load(held[1], 0b0011, key=key(env, 8))
    release = env.store(flag, 0b0001, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 8))
    acquire = env.load(held[2], 0b0001, scope=SCOPE_DEVICE, key=key(env, 9))
    acquire_fence = env.fence(SEM_ACQUIRE, SCOPE_DEVICE, key=key(env, 9))
    await env.run(cycles=200, until_idle=False)

    assert fence.done is None, "release fence answered before its older load was granted"
    assert release.sent is None, "store-release issued before its older load was granted"
    assert acquire_fence.done is None, "acquire fence answered before its older load was granted"

    env.free_bank(0)
    await env.run()
    for load, waiter, done in ((bypass, fence, fence.done), (miss, release, release.sent),
                               (acquire, acquire_fence, acquire_fence.done)):
        gap = done - load.taken
        dut._log.info("grant to completion of %d/%d: %d cycles", waiter.warp, waiter.tag, gap)
        assert gap <= 8, f"release completed {gap} cycles after the grant"


@cocotb.test()
async def test_merged_load_record(dut):
    """A merge replaces the record only with a younger position."""
    env = await start(dut, latency=(30, 30))
    p_line, q_line, r_line, s_line = lines_in_bank(0, 4)
    flags = lines_in_bank(1, 2)
    env.hold_bank(0)

    # The merge into the older fetch of P must not hide the queued load of Q
    env.load(p_line, 0b0001, key=key(env, 1))
    q_load = env.load(q_line, 0b0001, key=key(env, 0))
    env.load(p_line, 0b0001, key=key(env, 0))
    first = env.store(flags[0], 0b0001, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 0))

    # The merge into the younger fetch of S must replace the record of R
    env.load(r_line, 0b0001, key=key(env, 2))
    env.load(s_line, 0b0001, key=key(env, 3))
    s_merge = env.load(s_line, 0b0001, key=key(env, 2))
    second = env.store(flags[1], 0b0001, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 2))
    await env.run(cycles=60, until_idle=False)
    assert len(fills_for(env, p_line)) == 0 and env.voq[0], "fetches should wait at bank 0"
    assert len(env.voq[0]) == 4, f"expected four fetches queued, got {len(env.voq[0])}"

    env.hold_bank(0, allow=1)
    await env.run(cycles=60, until_idle=False)
    assert first.sent is None, "merged load hid the younger queued load of its warp"

    env.hold_bank(0, allow=2)
    await env.run(cycles=60, until_idle=False)
    assert first.sent is not None and first.sent > q_load.taken
    assert second.sent is None, "merge into a younger fetch did not replace the record"

    env.free_bank(0)
    await env.run()
    assert second.sent > max(fill[0] for fill in fills_for(env, s_line))
    assert s_merge.sent is None, "the merged load sent a fetch of its own"


@cocotb.test()
async def test_acquire_fill_in_flight(dut):
    """An acquire while a fill is in flight to the same sector: the fill answers
    its loads and is not installed."""
    env = await start(dut, latency=(80, 80))
    line = lines_in_bank(2, 1)[0]
    flag = lines_in_bank(3, 1)[0]

    env.load(line, 0b0011, key=key(env, 1))
    await env.run(cycles=20, until_idle=False)
    env.fence(SEM_ACQUIRE, SCOPE_DEVICE, key=key(env, 2))
    await env.run()
    env.load(line, 0b0001, key=key(env, 3))
    await env.run()
    assert len(fills_for(env, line)) == 2, "fill in flight across an acquire fence was installed"

    # Load-acquire: its response clears the L1 while another fill is in flight
    other = lines_in_bank(2, 2)[1]
    env.load(other, 0b0001, key=key(env, 4))
    await env.run(cycles=20, until_idle=False)
    env.latency = (5, 5)
    acquire = env.load(flag, 0b0001, scope=SCOPE_DEVICE, sem=SEM_ACQUIRE, key=key(env, 5))
    await env.run()
    assert env.flash_cycles and env.flash_cycles[-1] == acquire.done, \
        "load-acquire did not clear the L1 as its response was taken for the port"
    env.load(other, 0b0001, key=key(env, 6))
    await env.run()
    assert len(fills_for(env, other)) == 2, "fill in flight across a load-acquire was installed"


@cocotb.test()
async def test_system_acquire_order(dut):
    """A system acquire waits for its older loads, requests the advance, and clears
    the L1 only once the advance is done."""
    env = await start(dut, latency=(10, 10), sys_delay=40)
    line = lines_in_bank(2, 1)[0]
    held = lines_in_bank(0, 1)[0]
    env.load(line, 0b0001, key=key(env, 1))
    await env.run()

    env.hold_bank(0)
    older = env.load(held, 0b0001, scope=SCOPE_DEVICE, key=key(env, 2))
    fence = env.fence(SEM_ACQUIRE, SCOPE_SYSTEM, key=key(env, 2))
    await env.run(cycles=60, until_idle=False)
    assert not env.sys_events, "advance requested before the older load was granted"

    env.free_bank(0)
    await env.run(until=lambda: env.sys_events, limit=500)
    request = env.sys_events[0][0]
    assert request > older.taken
    env.load(line, 0b0001, key=key(env, 3))
    await env.run(cycles=20, until_idle=False)
    assert len(fills_for(env, line)) == 1, "L1 cleared before the advance was done"
    await env.run()
    done = [cycle for cycle, what in env.sys_events if what == "done"][0]
    assert fence.done > done, "system acquire answered before the advance was done"
    assert any(done <= cycle < fence.done for cycle in env.flash_cycles), "no L1 clear after advance"
    env.load(line, 0b0001, key=key(env, 4))
    await env.run()
    assert len(fills_for(env, line)) == 2, "system acquire left the L1 valid"

    # Two fences and a load-acquire of different warps, served one advance at a time
    env.sys_events.clear()
    fences = [env.fence(SEM_ACQ_REL, SCOPE_SYSTEM, key=key(env, warp)) for warp in (5, 6)]
    load_acquire = env.load(line, 0b0001, scope=SCOPE_SYSTEM, sem=SEM_ACQUIRE, key=key(env, 7))
    await env.run()
    kinds = [what for _, what in env.sys_events]
    assert kinds == ["req", "done"] * 3, f"advances overlapped: {env.sys_events}"
    dones = [cycle for cycle, what in env.sys_events if what == "done"]
    for req in fences + [load_acquire]:
        assert any(cycle < req.done for cycle in dones)
    assert load_acquire.done > min(dones), "system load-acquire answered before any advance"


@cocotb.test()
async def test_parked_stalls(dut):
    """The port holds a younger access of a parked warp to its line, and its second
    release, until the parked store-release issues."""
    env = await start(dut, latency=(8, 8))
    stuck_line = lines_in_bank(0, 1)[0]
    flag = lines_in_bank(1, 1)[0]
    elsewhere = lines_in_bank(2, 1)[0]
    env.hold_bank(0)

    env.store(stuck_line, 0b0001, key=key(env, 10))
    release = env.store(flag, 0b0001, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, 10))
    ahead = env.store(elsewhere, 0b0001, key=key(env, 10))
    await env.run(cycles=40, until_idle=False)
    same_line = env.load(flag, 0b0100, key=key(env, 10))
    await env.run(cycles=60, until_idle=False)
    second = env.store(elsewhere, 0b0010, sem=SEM_RELEASE, scope=SCOPE_WG, key=key(env, 10))
    behind = [env.load(elsewhere, 0b0001, scope=SCOPE_DEVICE, key=key(env, warp))
              for warp in (11, 12, 13)]
    await env.run(cycles=60, until_idle=False)
    assert ahead.done is not None, "younger store to another line did not flow"
    assert same_line.sent is None and same_line.done is None, "access to the parked line passed"
    assert second.sent is None
    assert all(req.sent is None for req in behind), "a request passed the stalled port"
    stalled = env.stall_cycles

    env.free_bank(0)
    await env.run()
    assert same_line.sent > release.sent, "load of the parked line reached the L2 first"
    assert second.sent > release.sent
    assert stalled > 0, "the CU port never stalled"


@cocotb.test()
async def test_fence_latency(dut):
    """Device release fences against the later of their acceptance and their last
    older acknowledgment while hit data streams on the same CU port."""
    env = await start(dut, latency=(12, 30), gap_prob=0.0)
    resident = [0x500 + index for index in range(16)]
    for line in resident:
        env.load(line, 0b1111)
    await env.run()

    rng = env.rng
    measured = []
    waited = 0
    for _ in range(30):
        stores = [env.store(rng.choice(lines_in_bank(rng.randrange(4), 6, base=0x2000)), 0b0001,
                            key=key(env, 0)) for _ in range(rng.randrange(1, 4))]
        fence = env.fence(SEM_RELEASE, SCOPE_DEVICE, key=key(env, 0))
        for _ in range(12):
            env.load(rng.choice(resident), 0b1111, key=env.free_key(warp=other_warp(rng.randrange(8, 40))))
        await env.run()
        measured.append(fence_latency(fence, stores))
        waited += max(store.done for store in stores) > fence.accepted
    dut._log.info("fence latency after the later of acceptance and the last older acknowledgment: "
                  "%s cycles (%d fences, %d waited for a store), target %d", sorted(set(measured)),
                  len(measured), waited, FENCE_TARGET)
    assert waited, "no fence waited for its stores"
    assert max(measured) <= FENCE_TARGET, f"fence latency {max(measured)} over the target"
    assert all(req.op != OP_LOAD or req.done for req in env.history[0])


# Warps that compete with the highest warp in the fairness tests, and the
# releases each of them keeps issuing
RIVALS = min(7, N_WARP - 1)
RIVAL_ROUNDS = 40


def rival_lines(warp):
    """Two lines of banks 1 to 3 for each rival warp, so bank 0 can be held."""
    lines = sum((lines_in_bank(bank, 8, base=0x3000) for bank in (1, 2, 3)), [])
    return lines[2 * warp:2 * warp + 2]


@cocotb.test()
async def test_fence_fairness(dut):
    """A release fence of the highest warp becomes ready while lower warps keep a
    fence ready in every cycle. One fence answers a cycle, so a fair pick answers
    it after at most one fence of each rival: within the grant-to-completion
    bound of test_load_order_by_grant (8 cycles) plus one cycle per rival."""
    env = await start(dut, latency=(4, 4), gap_prob=0.0, take_prob=1.0)
    high = N_WARP - 1
    bound = 8 + RIVALS
    held = lines_in_bank(0, 1)[0]
    env.hold_bank(0)

    load = env.load(held, 0b0001, scope=SCOPE_DEVICE, key=key(env, high))
    fence = env.fence(SEM_RELEASE, SCOPE_DEVICE, key=key(env, high))
    await env.run(until=lambda: fence.accepted is not None, limit=200)
    rivals = [env.fence(SEM_RELEASE, SCOPE_WG, key=key(env, warp))
              for _ in range(RIVAL_ROUNDS) for warp in range(RIVALS)]
    await env.run(cycles=40, until_idle=False)
    assert fence.done is None, "release fence answered before its older load was granted"

    env.free_bank(0)
    await env.run()
    wait = fence.done - load.taken
    later = sum(1 for rival in rivals if rival.done > fence.done)
    dut._log.info("grant to answer of warp %d: %d cycles with %d rivals, bound %d, "
                  "%d rival fences answered after it", high, wait, RIVALS, bound, later)
    # The load's data takes turns with the rivals' answers at the CU port
    dut._log.info("grant to data of the older load: %d cycles, last rival answered %d cycles "
                  "after the grant", load.done - load.taken, max(rival.done for rival in rivals) - load.taken)
    assert wait <= bound, f"fence of warp {high} answered {wait} cycles after its grant"
    assert later > 0, "the rivals stopped before the fence was answered"


@cocotb.test()
async def test_park_fairness(dut):
    """A store-release of the highest warp becomes ready while lower warps keep
    parking two-beat store-releases. A fair pick issues it after at most the
    issue in progress and one issue of each rival. An issue takes the read
    ahead of the beats, two beats and the clear pass of the release parked
    behind it, so the bound is four cycles for each of them and for its own
    issue, counted from its older store's acknowledgment."""
    env = await start(dut, latency=(4, 4), gap_prob=0.0, take_prob=1.0)
    high = N_WARP - 1
    bound = 4 * (RIVALS + 2)
    held = lines_in_bank(0, 1)[0]
    flag = lines_in_bank(1, 1, base=0x4000)[0]
    env.hold_bank(0)

    older = env.store(held, 0b0001, key=key(env, high))
    release = env.store(flag, 0b1111, sem=SEM_RELEASE, scope=SCOPE_DEVICE, key=key(env, high))
    await env.run(until=lambda: release.accepted is not None, limit=200)
    rivals = [env.store(rival_lines(warp)[rounds % 2], 0b1111, sem=SEM_RELEASE,
                        scope=SCOPE_DEVICE, key=key(env, warp))
              for rounds in range(RIVAL_ROUNDS) for warp in range(RIVALS)]
    await env.run(cycles=60, until_idle=False)
    assert release.sent is None, "store-release issued before its older store was acknowledged"

    env.free_bank(0)
    await env.run()
    issued = [cycle for cycle, warp in env.park_issues if warp == high]
    assert len(issued) == 1, f"warp {high} issued {len(issued)} parked releases"
    wait = issued[0] - older.done
    later = sum(1 for rival in rivals if rival.sent > release.sent)
    dut._log.info("acknowledgment to issue of warp %d: %d cycles with %d rivals, bound %d, "
                  "%d rival releases sent after it", high, wait, RIVALS, bound, later)
    assert wait <= bound, f"store-release of warp {high} issued {wait} cycles after its acknowledgment"
    assert later > 0, "the rivals stopped before the store-release issued"


# A response beat may lose two cycles to the slot, then it takes the port and
# is on the CU port a cycle later
RSP_BOUND = 3
# A malformed request is answered two cycles after it is accepted, and its
# error beat may wait for one fence answer ahead of it in the slot
ERR_BOUND = 3


def rival_fences(env):
    return [env.fence(SEM_RELEASE, SCOPE_WG, key=key(env, warp))
            for _ in range(RIVAL_ROUNDS) for warp in range(RIVALS)]


@cocotb.test()
async def test_response_fairness(dut):
    """Crossbar data of a device load, hit data from the line buffer and the error
    beat of a malformed request of the highest warp, each while seven lower warps
    keep a fence answer in the slot in every cycle. Each response beat must leave
    within RSP_BOUND cycles of being first offered to the CU port, and the error
    beat within ERR_BOUND cycles of its request."""
    env = await start(dut, latency=(4, 4), gap_prob=0.0, take_prob=1.0)
    high = N_WARP - 1
    device_line = lines_in_bank(0, 1)[0]
    hit_line = lines_in_bank(1, 1, base=0x5000)[0]
    env.load(hit_line, 0b1111, key=key(env, high))
    await env.run()

    def leave(req, source):
        waits = [(left - offered, half) for kind, warp, tag, half, offered, left in env.port_waits
                 if kind == source and (warp, tag) == (req.warp, req.tag)]
        assert len(waits) == 2, f"{source} beats of {req.warp}/{req.tag} not seen: {waits}"
        return waits

    results = {}
    problems = []
    for source in ("xrsp", "line", "err"):
        rivals = rival_fences(env)
        await env.run(cycles=20, until_idle=False)
        # The highest warp's request goes to the head of the CU queue, ahead of
        # the rivals' next fences
        if source == "err":
            warp, tag = key(env, high)
            bad = Request(warp, tag, OP_LOAD, hit_line, 0b0000, kind="malformed")
            env.cu_queue.appendleft(bad)
            await env.run(until=lambda: bad.accepted is not None and (warp, tag) not in env.expect,
                          limit=2000)
            results[source] = [(env.cycle - bad.accepted, 0)]
            finished = env.cycle
        else:
            line, scope = (device_line, SCOPE_DEVICE) if source == "xrsp" else (hit_line, SCOPE_WG)
            load = env.load(line, 0b1111, scope=scope, key=key(env, high))
            env.cu_queue.appendleft(env.cu_queue.pop())
            await env.run(until=lambda: load.done is not None, limit=2000)
            results[source] = leave(load, source)
            finished = load.done
        later = sum(1 for rival in rivals if rival.done is None or rival.done > finished)
        dut._log.info("%s: cycles from offer (or request) to the CU port %s, %d rival fences "
                      "answered after it", source, results[source], later)
        if later == 0:
            problems.append(f"{source}: the rivals stopped before the response left")
        await env.run()
    assert len(fills_for(env, hit_line)) == 1, "the hit line was fetched again"

    for source, bound in (("xrsp", RSP_BOUND), ("line", RSP_BOUND), ("err", ERR_BOUND)):
        worst = max(wait for wait, _ in results[source])
        if worst > bound:
            problems.append(f"{source} response waited {worst} cycles, bound {bound}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_system_fence_fairness(dut):
    """A system acquire fence of the highest warp waits for the generation advance
    while seven lower warps issue system-scope load-acquires back to back, so a
    held response beat waits for an advance at almost every moment. The fence
    must get its advance after at most the advance in progress and one advance
    for a held beat, so at most three advances start between its acceptance
    and its answer."""
    env = await start(dut, latency=(4, 4), gap_prob=0.0, take_prob=1.0, sys_delay=4)
    high = N_WARP - 1
    rounds = 10
    bound = 3
    rivals = [env.load(rival_lines(warp)[index % 2], 0b0001, scope=SCOPE_SYSTEM,
                       sem=SEM_ACQUIRE, key=key(env, warp))
              for index in range(rounds) for warp in range(RIVALS)]
    await env.run(cycles=60, until_idle=False)
    fence = env.fence(SEM_ACQUIRE, SCOPE_SYSTEM, key=key(env, high))
    env.cu_queue.appendleft(env.cu_queue.pop())
    await env.run()

    started = [cycle for cycle, what in env.sys_events
               if what == "req" and fence.accepted < cycle <= fence.done]
    later = sum(1 for rival in rivals if rival.done > fence.done)
    dut._log.info("advances started between the acceptance and the answer of the fence of "
                  "warp %d: %d, bound %d, %d rival load-acquires answered after it",
                  high, len(started), bound, later)
    assert later > 0, "the rivals stopped before the fence was answered"
    assert len(started) <= bound, f"{len(started)} advances went ahead of the fence"
