"""Scoreboard of the Rillet-L2 compute-unit ports."""

from collections import Counter

from rl_model import MemoryModel, atomic_word, is_acquire, malformed
from rl_types import BEAT_BYTES, LINE_BYTES, Op, Response, Sem

OP_NAMES = {Op.LOAD: "load", Op.STORE: "store", Op.ATOMIC: "atomic", Op.FENCE: "fence"}


class _Pending:
    """One accepted request waiting for its response."""

    __slots__ = ("cu", "req", "accept", "error", "halves", "beats", "access", "what")

    def __init__(self, cu, req, accept):
        self.cu = cu
        self.req = req
        self.accept = accept
        self.error = None
        self.halves = [0]
        self.beats = []
        self.access = None
        self.what = f"cu {cu} warp {req.warp} tag {req.tag} {OP_NAMES.get(req.op, f'op {req.op}')}"


class Scoreboard:
    """Matches responses to requests, checks every beat and asks the model for allowed data.

    scope_built and atomics_built say whether the scope engine and the atomic unit exist. Until
    they do, fences, non-relaxed accesses and atomics must answer with an error. A load or
    atomic to a line in read_error_lines may answer with an error (AXI read error on its fetch),
    and so may one to a line in failed_lines, the lines that have had a read error so far.
    """

    def __init__(self, read_initial, scope_built=False, atomics_built=False, read_error_lines=None,
                 check_contract=True, failed_lines=None):
        self.scope_built = scope_built
        self.atomics_built = atomics_built
        self.read_error_lines = read_error_lines if read_error_lines is not None else set()
        self.failed_lines = failed_lines if failed_lines is not None else set()
        self.check_contract = check_contract
        self.stats = {
            "requests": 0, "responses": 0, "beats": 0, "errors": 0, "expected_errors": 0,
            "read_errors": 0, "loads": 0, "stores": 0, "atomics": 0, "fences": 0, "abandoned": 0,
            "resets": 0, "outcomes": Counter(),
        }
        self.model = MemoryModel(read_initial)
        self.model.counts = _merge(self.stats, self.model.counts)
        self.pending = {}
        self.blocked = {}
        self.declared = set()
        self.listeners = []
        self.watches = {}
        self.observed = {}

    # Port events

    def on_accept(self, cu, cycle, req):
        self.model.tick(cycle)
        key = (cu, req.warp, req.tag)
        pending = _Pending(cu, req, cycle)
        if key in self.pending:
            raise AssertionError(f"{pending.what}: tag reused at cycle {cycle} while the request accepted "
                                 f"at cycle {self.pending[key].accept} is outstanding")
        if self.check_contract:
            blocker = self.blocked.get((cu, req.warp))
            if blocker is not None:
                raise AssertionError(f"{pending.what}: accepted at cycle {cycle} while "
                                     f"{self.pending[blocker].what} still blocks the warp")
        self.stats["requests"] += 1

        reason = malformed(req) or self._not_built(req)
        if key in self.declared:
            self.declared.discard(key)
            reason = reason or "declared by the test"
        if reason:
            pending.error = reason
            self.stats["expected_errors"] += 1
        else:
            pending.access = self.model.accept(cu, cycle, req)
            if req.op == Op.LOAD:
                pending.halves = req.halves()
            elif req.op == Op.ATOMIC:
                pending.halves = [atomic_word(req)[0] // BEAT_BYTES]

        if req.op == Op.FENCE or is_acquire(req):
            self.blocked[(cu, req.warp)] = key
        self.pending[key] = pending

    def on_beat(self, cu, cycle, beat):
        self.model.tick(cycle)
        self.stats["beats"] += 1
        key = (cu, beat.warp, beat.tag)
        pending = self.pending.get(key)
        if pending is None:
            raise AssertionError(f"cu {cu} warp {beat.warp} tag {beat.tag}: response beat at cycle {cycle} "
                                 "with nothing outstanding")
        what = pending.what

        if beat.err:
            if pending.beats:
                raise AssertionError(f"{what}: error beat at cycle {cycle} after {len(pending.beats)} data beats")
            if not beat.last:
                raise AssertionError(f"{what}: error beat at cycle {cycle} without last")
            if pending.error is None:
                if not self._read_error_allowed(pending.req):
                    raise AssertionError(f"{what}: unexpected error response at cycle {cycle}")
                self.stats["read_errors"] += 1
                self.model.drop(pending.access)
                pending.access = None
            self.stats["errors"] += 1
            pending.beats.append(beat)
            self._complete(key, pending, cycle, 1)
            return

        if pending.error is not None:
            raise AssertionError(f"{what}: data beat at cycle {cycle}, expected an error ({pending.error})")
        index = len(pending.beats)
        final = index == len(pending.halves) - 1
        if beat.half != pending.halves[index]:
            raise AssertionError(f"{what}: beat {index} at cycle {cycle} has half {beat.half}, "
                                 f"expected {pending.halves[index]}")
        if bool(beat.last) != final:
            raise AssertionError(f"{what}: beat {index} of {len(pending.halves)} at cycle {cycle} has "
                                 f"last {int(beat.last)}")
        pending.beats.append(beat)

        if not final:
            return
        op = pending.req.op
        if op == Op.LOAD:
            line_data = Response(warp=beat.warp, tag=beat.tag, err=0, beats=pending.beats).line_bytes()
            self.model.check_load(pending.access, cycle, line_data, what)
        elif op == Op.ATOMIC:
            self.model.check_atomic(pending.access, cycle, beat.data, what)
        self._complete(key, pending, cycle, 0)

    def on_reset(self, cycle, read_memory):
        """Everything in flight is abandoned and memory restarts from read_memory."""
        self.model.tick(cycle)
        self.model.close(complete=False)
        self.stats["abandoned"] += len(self.pending)
        self.stats["resets"] += 1
        self.pending.clear()
        self.blocked.clear()
        self.declared.clear()
        self.watches.clear()
        self.model.reset(cycle, read_memory)

    def final_check(self):
        if self.pending:
            lines = [f"{pending.what} accepted at cycle {pending.accept}"
                     for pending in sorted(self.pending.values(), key=lambda item: item.accept)]
            shown = "; ".join(lines[:20]) + ("; ..." if len(lines) > 20 else "")
            raise AssertionError(f"{len(lines)} requests never answered: {shown}")
        self.model.close(complete=True)

    # Host memory

    def on_host_write(self, cycle, addr, data):
        """The host writes its memory. Call it before the memory changes."""
        self.model.host_write(cycle, addr, data)

    def check_host_read(self, cycle, addr, data, what="host read"):
        """The host read its memory: every acknowledged window store must be there."""
        self.model.check_host_read(cycle, addr, data, what)

    def host_allowed_values(self, byte_addr):
        return self.model.host_allowed_values(byte_addr)

    # Test hooks

    def expect_error(self, cu, warp, tag):
        """This request must answer with an error. Call it before or after acceptance."""
        pending = self.pending.get((cu, warp, tag))
        if pending is None:
            self.declared.add((cu, warp, tag))
            return
        if pending.error is None:
            if pending.beats:
                raise AssertionError(f"{pending.what}: error declared after its first beat")
            pending.error = "declared by the test"
            self.stats["expected_errors"] += 1
            self.model.drop(pending.access)
            pending.access = None

    def allowed_values(self, cu, req, byte_addr):
        """Values the model allows now for a read of one byte by req on port cu. An outstanding
        request is judged from its own acceptance; any other as if accepted now. None in the
        set stands for the result of an atomic that has not answered yet."""
        pending = self.pending.get((cu, req.warp, req.tag))
        access = pending.access if pending is not None and pending.req is req else None
        return self.model.allowed_values(cu, req, byte_addr, access)

    def watch(self, cu, warp, tag, name, addr, size=4):
        """Record in observed[name] the value that a load or atomic returns at addr."""
        self.watches[(cu, warp, tag)] = (name, addr, size)

    def count_outcome(self, outcome):
        self.stats["outcomes"][outcome] += 1

    def add_listener(self, callback):
        """callback(cu, cycle, req, response) on every completed response."""
        self.listeners.append(callback)

    # Helpers

    def _not_built(self, req):
        if req.op == Op.ATOMIC and not self.atomics_built:
            return "atomic unit not built"
        if (req.op == Op.FENCE or req.sem != Sem.RELAXED) and not self.scope_built:
            return "scope engine not built"
        return None

    def _read_error_allowed(self, req):
        line = req.line()
        return req.op in (Op.LOAD, Op.ATOMIC) and (line in self.read_error_lines or line in self.failed_lines)

    def _complete(self, key, pending, cycle, err):
        del self.pending[key]
        if self.blocked.get((pending.cu, pending.req.warp)) == key:
            del self.blocked[(pending.cu, pending.req.warp)]
        self.stats["responses"] += 1
        req = pending.req
        if pending.access is not None:
            self.model.finish(pending.access, cycle)
            name = OP_NAMES[req.op] + "s"
            self.stats[name] += 1

        watch = self.watches.pop(key, None)
        response = Response(warp=req.warp, tag=req.tag, err=err, beats=pending.beats)
        if watch is not None and not err:
            name, addr, size = watch
            offset = addr % LINE_BYTES
            self.observed[name] = int.from_bytes(response.line_bytes()[offset:offset + size], "little")
        for callback in self.listeners:
            callback(pending.cu, cycle, req, response)


def _merge(stats, counts):
    """Share one dictionary between the scoreboard and model counters."""
    for name, value in counts.items():
        stats.setdefault(name, value)
    return stats
