# ============================================================================
# repair.py : repair host and redundancy analyzer model
# ============================================================================
import bisect
import itertools

# ----------------------------------------------------------------------------
# Register indices and fields
# ----------------------------------------------------------------------------
RH_ID = 16
RH_CTRL = 17
RH_CMD = 18
RH_STATUS = 19
RH_SOL_LO = 20
RH_SOL_HI = 21
RH_REP_LO = 22
RH_REP_HI = 23
RH_LOAD_LO = 24
RH_LOAD_HI = 25

CMD_CLEAR = 1 << 0
CMD_TRANSFER = 1 << 1
CMD_LOAD_CLEAR = 1 << 2
CMD_APPLY = 1 << 3
CMD_BITS = 4

ST_CLEAN = 0
ST_REPAIRABLE = 1
ST_UNREPAIRABLE = 2
ST_ANALYZING = 3
ST_TRANSFER_ERR = 4
ST_WRITE_ERR = 5
ST_CMD_ERR = 6
ST_ROWS_LSB = 8
ST_COLS_LSB = 10
ST_COUNT_LSB = 16
COUNT_MAX = 0xFFFF

ID_TAG = 0xA5
ID_KIND_REPAIR = 2
SPARES = 2
MASK32 = 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Repair word
# ----------------------------------------------------------------------------
def sub_orders(rows, cols):
    """Distinct token orders, row token before IO token, sorted."""
    orders = set(itertools.permutations('r' * rows + 'c' * cols))
    return sorted(orders, key=lambda o: [0 if t == 'r' else 1 for t in o])


def row_of(node, addr):
    return (addr >> node.cmux_log2) & ((1 << node.row_w) - 1)


def pack_word(node, rows, ios):
    """Repair word from row slots and IO slots (None for a free spare)."""
    word = 0
    offset = 0
    for i in range(node.rows):
        value = rows[i] if i < len(rows) else None
        if value is not None:
            word |= (1 | (value << 1)) << offset
        offset += 1 + node.row_w
    for i in range(node.cols):
        value = ios[i] if i < len(ios) else None
        if value is not None:
            word |= (1 | (value << 1)) << offset
        offset += 1 + node.io_w
    return word


def unpack_word(node, word):
    """Row slots and IO slots of a repair word, None where disabled."""
    rows = []
    ios = []
    offset = 0
    for _ in range(node.rows):
        field = (word >> offset) & ((1 << (1 + node.row_w)) - 1)
        rows.append(field >> 1 if field & 1 else None)
        offset += 1 + node.row_w
    for _ in range(node.cols):
        field = (word >> offset) & ((1 << (1 + node.io_w)) - 1)
        ios.append(field >> 1 if field & 1 else None)
        offset += 1 + node.io_w
    return rows, ios


def word_mask(node):
    return (1 << node.rw) - 1


def word_pins(node, word):
    """Spare-select pins driven by a repair word."""
    rows, ios = unpack_word(node, word)
    pins = {'row_en': [0] * SPARES, 'row_addr': [0] * SPARES,
            'col_en': [0] * SPARES, 'col_io': [0] * SPARES}
    for i, value in enumerate(rows):
        if value is not None:
            pins['row_en'][i] = 1
            pins['row_addr'][i] = value
    for i, value in enumerate(ios):
        if value is not None:
            pins['col_en'][i] = 1
            pins['col_io'][i] = value
    return pins


def covers(node, word, cells):
    """True when the enabled spares of a word cover every (row, io) cell."""
    rows, ios = unpack_word(node, word)
    row_set = set(r for r in rows if r is not None)
    io_set = set(c for c in ios if c is not None)
    return all(r in row_set or c in io_set for r, c in cells)


# ----------------------------------------------------------------------------
# Sub-analyzer
# ----------------------------------------------------------------------------
class SubAnalyzer:
    def __init__(self, order, rows, cols):
        self.order = order
        self.rows = [None] * rows
        self.ios = [None] * cols
        self.position = 0
        self.failed = False

    def restart(self, rows, ios):
        self.rows = list(rows)
        self.ios = list(ios)
        self.position = 0
        self.failed = False

    def free(self, kind):
        slots = self.rows if kind == 'r' else self.ios
        return any(s is None for s in slots)

    def spares(self):
        return (sum(r is not None for r in self.rows)
                + sum(c is not None for c in self.ios))

    def fail_word(self, row, bits):
        if self.failed or row in self.rows:
            return
        for bit in bits:
            if bit in self.ios:
                continue
            k = self.position
            while k < len(self.order) and not self.free(self.order[k]):
                k += 1
            if k == len(self.order):
                self.failed = True
                return
            self.position = k + 1
            if self.order[k] == 'r':
                self.rows[self.rows.index(None)] = row
                return
            self.ios[self.ios.index(None)] = bit


class Analyzer:
    """Sub-analyzers over every token order, one word per call."""

    def __init__(self, node):
        self.node = node
        self.subs = [SubAnalyzer(o, node.rows, node.cols)
                     for o in sub_orders(node.rows, node.cols)]
        self.count = 0
        self.clean = True

    def clear(self, repair_word):
        rows, ios = unpack_word(self.node, repair_word)
        for sub in self.subs:
            sub.restart(rows, ios)
        self.count = 0
        self.clean = True

    def event(self, addr, bits):
        self.count = min(COUNT_MAX, self.count + 1)
        failing = [b for b in range(self.node.width) if (bits >> b) & 1]
        if not failing:
            return
        self.clean = False
        row = row_of(self.node, addr)
        for sub in self.subs:
            sub.fail_word(row, failing)

    def choice(self):
        """Index of the chosen sub-analyzer, or None when unrepairable."""
        best = None
        for i, sub in enumerate(self.subs):
            if sub.failed:
                continue
            if best is None or sub.spares() < self.subs[best].spares():
                best = i
        return best

    def snapshot(self):
        best = self.choice()
        if best is None:
            return {'repairable': False, 'solution': 0, 'rows_used': 0,
                    'ios_used': 0, 'count': self.count, 'clean': self.clean,
                    'sub': None}
        sub = self.subs[best]
        return {'repairable': True,
                'solution': pack_word(self.node, sub.rows, sub.ios),
                'rows_used': sum(r is not None for r in sub.rows),
                'ios_used': sum(c is not None for c in sub.ios),
                'count': self.count, 'clean': self.clean, 'sub': best}


def analyse(node, events, preload=0):
    """Snapshot after a CLEAR with 'preload' in the repair register and then
    the (addr, bits) events in order."""
    analyzer = Analyzer(node)
    analyzer.clear(preload)
    for addr, bits in events:
        analyzer.event(addr, bits)
    return analyzer.snapshot()


# ----------------------------------------------------------------------------
# Repair host with the cycle rules
# ----------------------------------------------------------------------------
class RepairHostModel:
    """One repair host. Calls may come in any order: the model keeps every
    event and write and replays them in cycle order when asked."""

    def __init__(self, node):
        if node.kind != 'repair':
            raise ValueError('node %d is not a repair host' % node.node_id)
        self.node = node
        self.events = []
        self.writes = []
        self.reset_cycle = 0
        self._dirty = True

    # ------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------
    def fail_event(self, cycle, addr, bits):
        self.events.append((cycle, addr, bits))
        self._dirty = True

    def reg_write(self, cycle, idx, value, bcast=False):
        self.writes.append((cycle, idx, value & MASK32, bool(bcast)))
        self._dirty = True

    def reset(self, cycle):
        """The host is in reset up to and including 'cycle'; history before
        it is dropped."""
        self.reset_cycle = cycle + 1
        self.events = [e for e in self.events if e[0] > cycle]
        self.writes = [w for w in self.writes if w[0] > cycle]
        self._dirty = True

    # ------------------------------------------------------------------
    # Outputs
    # ------------------------------------------------------------------
    def reg_read(self, cycle, idx):
        self._run()
        state = self._state_in(cycle)
        view = self._view_in(cycle)
        return self._read(state, view, idx)

    def pins(self, cycle):
        self._run()
        return word_pins(self.node, self._state_in(cycle)['rep'])

    def pin_history(self):
        self._run()
        history = []
        for cycle, state in self._states:
            pins = word_pins(self.node, state['rep'])
            if not history or history[-1][1] != pins:
                history.append((cycle, pins))
        return history

    def repair_word(self, cycle):
        self._run()
        return self._state_in(cycle)['rep']

    def settled(self, cycle):
        """False where status and solution are not yet defined:
        an event taken three cycles before, or a command acting at one of the
        three edges before."""
        self._run()
        if cycle - 3 in self._seen:
            return False
        for edge in self._command_edges:
            if cycle - 3 <= edge <= cycle - 1:
                return False
        return True

    def taken_events(self):
        """Events analysed since reset, without those a CLEAR discarded."""
        self._run()
        return list(self._taken)

    # ------------------------------------------------------------------
    # Replay
    # ------------------------------------------------------------------
    def _read(self, state, view, idx):
        node = self.node
        if idx == RH_ID:
            return (node.rows | (node.cols << 2) | (node.row_w << 4)
                    | (node.io_w << 9) | (node.width << 12)
                    | (ID_KIND_REPAIR << 20) | (ID_TAG << 24))
        if idx == RH_CTRL:
            return state['enable']
        if idx == RH_STATUS:
            value = (view['clean'] << ST_CLEAN
                     | view['repairable'] << ST_REPAIRABLE
                     | (not view['repairable']) << ST_UNREPAIRABLE
                     | state['enable'] << ST_ANALYZING
                     | state['transfer_err'] << ST_TRANSFER_ERR
                     | state['write_err'] << ST_WRITE_ERR
                     | state['cmd_err'] << ST_CMD_ERR
                     | view['rows_used'] << ST_ROWS_LSB
                     | view['ios_used'] << ST_COLS_LSB
                     | view['count'] << ST_COUNT_LSB)
            return int(value)
        if idx == RH_SOL_LO:
            return view['solution'] & MASK32
        if idx == RH_SOL_HI:
            return view['solution'] >> 32
        if idx == RH_REP_LO:
            return state['rep'] & MASK32
        if idx == RH_REP_HI:
            return state['rep'] >> 32
        if idx == RH_LOAD_LO:
            return state['load'] & MASK32
        if idx == RH_LOAD_HI:
            return state['load'] >> 32
        return 0

    @staticmethod
    def _pick(timeline, cycle):
        k = bisect.bisect_right(timeline, cycle, key=lambda item: item[0])
        return timeline[max(k, 1) - 1][1]

    def _state_in(self, cycle):
        """Register state in 'cycle', after every edge before it."""
        return self._pick(self._states, cycle)

    def _view_in(self, cycle):
        return self._pick(self._views, cycle)

    def _run(self):
        if not self._dirty:
            return
        node = self.node
        mask = word_mask(node)
        state = {'enable': 0, 'rep': 0, 'load': 0, 'rep_lo': 0, 'load_lo': 0,
                 'transfer_err': 0, 'write_err': 0, 'cmd_err': 0}
        analyzer = Analyzer(node)
        analyzer.clear(0)
        self._states = [(self.reset_cycle, dict(state))]
        self._views = [(self.reset_cycle, analyzer.snapshot())]
        self._taken = []
        self._seen = []
        self._command_edges = []

        writes = sorted(self.writes, key=lambda w: w[0])
        events = sorted(self.events, key=lambda e: e[0])
        for a, b in zip(events, events[1:]):
            if a[0] == b[0]:
                raise ValueError('two fail events in cycle %d' % a[0])
        for a, b in zip(writes, writes[1:]):
            if a[0] == b[0]:
                raise ValueError('two register writes in cycle %d' % a[0])
        write_at = dict((w[0], w) for w in writes)
        event_at = dict((e[0], e) for e in events)

        # Edge e acts on the write of cycle e and analyses the event taken
        # in cycle e - 2. The view visible in cycle c covers the events
        # analysed at edges up to c - 2, so an event of cycle d shows from
        # cycle d + 4. A CLEAR at edge e discards the events taken in cycles
        # e - 2 and e - 1, still in the pipeline.
        edges = sorted(set([w[0] for w in writes] + [e[0] + 2 for e in events]))
        clear_edges = set()
        pending_views = []
        for edge in edges:
            while pending_views and pending_views[0][0] <= edge:
                self._views.append(pending_views.pop(0))
            view_now = self._view_in(edge)

            analysed = None
            if edge - 2 in event_at:
                d, addr, bits = event_at[edge - 2]
                if self._enable_in(d):
                    self._seen.append(d)
                    if edge - 1 not in clear_edges:
                        analysed = (d, addr, bits)

            command = 0
            if edge in write_at:
                _, idx, value, bcast = write_at[edge]
                command = self._write(state, idx, value, bcast, mask)

            if command == CMD_CLEAR:
                self._command_edges.append(edge)
                clear_edges.add(edge)
                analyzer.clear(state['rep'])
                state['transfer_err'] = 0
                state['write_err'] = 0
                state['cmd_err'] = 0
                pending_views = []
                self._views.append((edge + 1, analyzer.snapshot()))
                analysed = None
            elif command == CMD_TRANSFER:
                self._command_edges.append(edge)
                if view_now['repairable']:
                    state['rep'] = view_now['solution'] & mask
                else:
                    state['transfer_err'] = 1
            elif command == CMD_LOAD_CLEAR:
                state['load'] = 0
            elif command == CMD_APPLY:
                self._command_edges.append(edge)
                state['rep'] = state['load']

            if analysed is not None:
                self._taken.append(analysed)
                analyzer.event(analysed[1], analysed[2])
                pending_views.append((analysed[0] + 4, analyzer.snapshot()))

            self._states.append((edge + 1, dict(state)))
        self._views.extend(pending_views)
        self._dirty = False

    def _enable_in(self, cycle):
        return self._state_in(cycle)['enable']

    def _write(self, state, idx, value, bcast, mask):
        """Apply a register write; returns the command bit that acts."""
        if idx < 16:
            if not bcast:
                state['write_err'] = 1
            return 0
        if idx == RH_CTRL:
            state['enable'] = value & 1
        elif idx == RH_CMD:
            if value == 0:
                return 0
            if value & (value - 1) or value >> CMD_BITS:
                state['cmd_err'] = 1
                return 0
            return value
        elif idx == RH_REP_LO:
            state['rep_lo'] = value
        elif idx == RH_REP_HI:
            state['rep'] = ((value << 32) | state['rep_lo']) & mask
        elif idx == RH_LOAD_LO:
            state['load_lo'] = value
        elif idx == RH_LOAD_HI:
            state['load'] = ((value << 32) | state['load_lo']) & mask
        else:
            state['write_err'] = 1
        return 0
