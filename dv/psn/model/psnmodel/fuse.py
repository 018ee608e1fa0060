# ============================================================================
# fuse.py : fuse controller model, records, load stream and program
# ============================================================================

# ----------------------------------------------------------------------------
# Register indices and fields
# ----------------------------------------------------------------------------
FUSE_CMD = 16
FUSE_STATUS = 17
FUSE_PULSE = 18
FUSE_NODE = 19
FUSE_REC_LO = 20
FUSE_REC_HI = 21
FUSE_END = 22
FUSE_SLOT = 23

FC_RELOAD = 1 << 0
FC_PROGRAM = 1 << 1

FS_BUSY = 0
FS_LOADED = 1
FS_DONE = 2
FS_VERIFY = 3
FS_FULL = 4
FS_REFUSED = 5
FS_INTERRUPTED = 6
FS_PARITY = 7
FS_NODE = 8
FS_WRITE = 9
FS_RECORDS_LSB = 16
FS_STICKY = 0x3FC
PULSE_RESET = 100

OP_REG_WRITE = 0x1
SYNC_HEADER = 0xF8A96BFA
BCAST_ID = 31
RH_CMD = 18
RH_LOAD_LO = 24
CMD_LOAD_CLEAR = 1 << 2
CMD_APPLY = 1 << 3
MASK32 = 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Packet words
# ----------------------------------------------------------------------------
def crc8(value24):
    """CRC-8, polynomial 0x07, over 24 bits sent most significant first."""
    crc = 0
    for i in range(23, -1, -1):
        top = ((crc >> 7) & 1) ^ ((value24 >> i) & 1)
        crc = (crc << 1) & 0xFF
        if top:
            crc ^= 0x07
    return crc


def header(opcode, node, index, length):
    body = (opcode & 0xF) | ((node & 0x1F) << 4) | ((index & 0x1F) << 9) \
        | ((length & 0x3FF) << 14)
    return body | (crc8(body) << 24)


def split(value, w):
    """A 32-bit value as 32/W words, least significant first."""
    return [(value >> (k * w)) & ((1 << w) - 1) for k in range(32 // w)]


def reg_write_words(w, node, index, values):
    words = split(header(OP_REG_WRITE, node, index, len(values)), w)
    for value in values:
        words += split(value & MASK32, w)
    return words


# ----------------------------------------------------------------------------
# Slots
# ----------------------------------------------------------------------------
def parity(node_id, word):
    return (bin(node_id & 0x1F).count('1') + bin(word).count('1')) & 1


def slot_value(row, node_id, word):
    """Bits of a valid record, bit 0 the valid bit."""
    word &= (1 << row.rwmax) - 1
    return 1 | (parity(node_id, word) << 1) | ((node_id & 0x1F) << 2) \
        | (word << 7)


def slot_fields(row, value):
    return {'valid': value & 1, 'parity': (value >> 1) & 1,
            'node': (value >> 2) & 0x1F,
            'word': (value >> 7) & ((1 << row.rwmax) - 1)}


class FuseModel:
    def __init__(self, row, image_bits=None, stuck_zero=(), dead_programs=()):
        self.row = row
        self.bits = [0] * row.fuse_bits
        if image_bits is not None:
            if isinstance(image_bits, int):
                for b in range(row.fuse_bits):
                    self.bits[b] = (image_bits >> b) & 1
                if image_bits >> row.fuse_bits:
                    raise ValueError('image wider than the fuse array')
            else:
                image_bits = list(image_bits)
                if len(image_bits) > row.fuse_bits:
                    raise ValueError('image wider than the fuse array')
                for b, v in enumerate(image_bits):
                    self.bits[b] = 1 if v else 0
        self.stuck = set(stuck_zero)
        for b in self.stuck:
            if not 0 <= b < row.fuse_bits:
                raise ValueError('stuck bit %d outside the array' % b)
        self.repair_ids = set(nd.node_id for nd in row.repair_nodes())

        # PROGRAMs, counted from 0, whose pulses blow nothing, and the pulse
        # numbers they take on the array's program port
        self.dead_programs = set(dead_programs)
        self.dead_pulses = []
        self.programs = 0
        self.pulses = 0

        self.last_blown = []
        self.reset()

    @classmethod
    def from_words(cls, row, words, stuck_zero=(), dead_programs=()):
        value = 0
        for k, word in enumerate(words):
            value |= (word & MASK32) << (32 * k)
        return cls(row, value, stuck_zero, dead_programs)

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    def reset(self):
        """Register reset; the array keeps its bits."""
        self.status = 0
        self.busy = 0
        self.loaded = 0
        self.records = 0
        self.pulse = PULSE_RESET
        self.node = 0
        self.rec = 0
        self.rec_lo = 0
        self.end = 0
        self.slot = 0
        self.events = []
        self.busy_last = -1
        self.timeline = None

    def reg_write(self, idx, value):
        value &= MASK32
        if idx == FUSE_CMD:
            command = value & (FC_RELOAD | FC_PROGRAM)
            if command == 0:
                return ''
            if self.busy or command == (FC_RELOAD | FC_PROGRAM):
                self.status |= 1 << FS_REFUSED
                return ''
            return 'reload' if command == FC_RELOAD else 'program'
        if idx == FUSE_STATUS:
            self.status &= ~(value & FS_STICKY)
            return ''
        if idx == FUSE_PULSE:
            if value & 0xFFFF == 0:
                self.status |= 1 << FS_WRITE
            else:
                self.pulse = value & 0xFFFF
            return ''
        if idx == FUSE_NODE:
            self.node = value & 0x1F
            return ''
        if idx == FUSE_REC_LO:
            self.rec_lo = value
            return ''
        if idx == FUSE_REC_HI:
            self.rec = ((value << 32) | self.rec_lo) & ((1 << self.row.rwmax) - 1)
            return ''
        self.status |= 1 << FS_WRITE
        return ''

    def reg_read(self, idx):
        if idx == FUSE_STATUS:
            return (self.status | (self.busy << FS_BUSY)
                    | (self.loaded << FS_LOADED)
                    | ((self.records & 0xFF) << FS_RECORDS_LSB))
        if idx == FUSE_PULSE:
            return self.pulse
        if idx == FUSE_NODE:
            return self.node
        if idx == FUSE_REC_LO:
            return self.rec & MASK32
        if idx == FUSE_REC_HI:
            return self.rec >> 32
        if idx == FUSE_END:
            return (self.end & 0xFFFF) | (self.row.slots << 16)
        if idx == FUSE_SLOT:
            return self.slot
        return 0

    # ------------------------------------------------------------------
    # Array
    # ------------------------------------------------------------------
    def image_words(self):
        words = []
        for k in range(self.row.fuse_words):
            value = 0
            for b in range(32):
                value |= self.bits[32 * k + b] << b
            words.append(value)
        return words

    def slot_read(self, index):
        size = self.row.slot_bits
        value = 0
        for b in range(size):
            value |= self.bits[index * size + b] << b
        return value

    def records_in_image(self):
        """(slot, kind, fields) for each slot up to the end of the list."""
        out = []
        for index in range(self.row.slots):
            value = self.slot_read(index)
            if value == 0:
                break
            fields = slot_fields(self.row, value)
            if not fields['valid']:
                kind = 'interrupted'
            elif parity(fields['node'], fields['word']) != fields['parity']:
                kind = 'parity'
            elif fields['node'] not in self.repair_ids:
                kind = 'node'
            else:
                kind = 'record'
            out.append((index, kind, fields))
        return out

    def list_end(self):
        return len(self.records_in_image())

    # ------------------------------------------------------------------
    # Load
    # ------------------------------------------------------------------
    def load(self):
        w = self.row.w
        records = self.records_in_image()
        stream = split(SYNC_HEADER, w)
        stream += reg_write_words(w, BCAST_ID, RH_CMD, [CMD_LOAD_CLEAR])
        applied = 0
        for _, kind, fields in records:
            if kind == 'interrupted':
                self.status |= 1 << FS_INTERRUPTED
            elif kind == 'parity':
                self.status |= 1 << FS_PARITY
            elif kind == 'node':
                self.status |= 1 << FS_NODE
            else:
                stream += reg_write_words(w, fields['node'], RH_LOAD_LO,
                                          [fields['word'] & MASK32,
                                           fields['word'] >> 32])
                applied += 1
        stream += reg_write_words(w, BCAST_ID, RH_CMD, [CMD_APPLY])
        self.records = applied
        self.end = len(records)
        self.loaded = 1
        return stream

    def applied_words(self):
        """Repair word per node after a load, by node identifier."""
        words = {}
        for _, kind, fields in self.records_in_image():
            if kind == 'record':
                words[fields['node']] = fields['word']
        return words

    def load_bound(self):
        """Longest load allowed, in cycles."""
        row = self.row
        return ((row.rdlat + 1) * row.fuse_words
                + (5 + 3 * row.slots) * (32 // row.w) + row.n + 32)

    # ------------------------------------------------------------------
    # Program
    # ------------------------------------------------------------------
    def program_order(self, node_id=None, word=None):
        """Bits a PROGRAM would blow in the next blank slot, in order, and
        the slot; (None, []) when the array is full."""
        node_id = self.node if node_id is None else node_id
        word = self.rec if word is None else word
        index = self.end
        while index < self.row.slots and self.slot_read(index) != 0:
            index += 1
        if index >= self.row.slots:
            return None, []
        value = slot_value(self.row, node_id, word)
        base = index * self.row.slot_bits
        order = [base + b for b in range(1, self.row.slot_bits)
                 if (value >> b) & 1]
        order.append(base)
        return index, order

    def slot_words(self, index):
        """Fuse words that slot 'index' lies in."""
        size = self.row.slot_bits
        return (index * size + size - 1) // 32 - index * size // 32 + 1

    def check_cycles(self, edge, count):
        """Cycles in which the blank check of a PROGRAM written at 'edge'
        reads 'count' slots from the end of the list on. Words are requested
        one per cycle from edge + 3 while the unread bits stay within the
        limit, and a slot is read three cycles after its last word returns."""
        row = self.row
        size = row.slot_bits
        first_bit = self.end * size
        first_word = first_bit // 32
        limit = size - 1 + 32 * (row.rdlat + 1)
        returned = []
        reads = []
        cycle = edge + 3
        while len(reads) < count:
            index = self.end + len(reads)
            last_word = (index * size + size - 1) // 32 - first_word
            ready = (last_word < len(returned)
                     and returned[last_word] + 3 <= cycle
                     and (not reads or reads[-1] < cycle))
            if ready:
                reads.append(cycle)
            unread = 32 * (first_word + len(returned)) - first_bit
            if (first_word + len(returned) < row.fuse_words
                    and unread <= limit + size * len(reads)):
                returned.append(cycle + row.rdlat)
            cycle += 1
        return reads

    def start_program(self, edge):
        """PROGRAM written at 'edge', as events that advance() applies.
        An event at cycle t changes what a read in cycle t sees."""
        row = self.row
        size = row.slot_bits
        node_id, word, pulse = self.node, self.rec, self.pulse
        start = self.end
        index, order = self.program_order(node_id, word)
        steps = (index if index is not None else row.slots) - start
        timeline = {'edge': edge, 'end': start, 'steps': steps, 'slot': index,
                    'order': order}
        self.events = []

        # FULL with no slot left to check
        if start >= row.slots:
            self._event(edge + 2, 'full', row.slots)
            timeline.update(busy_last=edge + 1, done=None, reads=[])
            self.busy_last = edge + 1
            return self._started(timeline)

        # blank check, the end moving past each used slot
        reads = self.check_cycles(edge, steps + (1 if index is not None else 0))
        for j in range(steps):
            self._event(reads[j] + 1, 'end', start + j + 1)
        timeline['reads'] = reads
        if index is None:
            self._event(reads[-1] + 1, 'full', row.slots)
            timeline.update(busy_last=reads[-1], done=None)
            self.busy_last = reads[-1]
            return self._started(timeline)

        # one cycle per 0 bit, address, setup, pulse and hold per 1 bit
        dead = self.programs in self.dead_programs
        self.programs += 1
        if dead:
            self.dead_pulses.append((self.pulses, len(order)))
        value = slot_value(row, node_id, word)
        base = index * size
        cycle = reads[-1] + 1
        blows = []
        for b in list(range(1, size)) + [0]:
            if (value >> b) & 1:
                # The array blows the bit at the edge that ends the hold
                # cycle, so a reset in that cycle leaves it unblown.
                hold = cycle + pulse + 2
                blows.append((base + b, hold))
                self._event(hold, 'blow', base + b, dead)
                cycle += pulse + 3
            else:
                cycle += 1
        last_hold = cycle - 1
        done = last_hold + 4 + row.rdlat + self.slot_words(index)
        self._event(done + 1, 'done', index, value)
        timeline.update(blows=blows, last_hold=last_hold, done=done,
                        busy_last=done, dead=dead)
        self.busy_last = done
        return self._started(timeline)

    def _event(self, cycle, kind, *args):
        self.events.append((cycle, len(self.events), kind, args))

    def _started(self, timeline):
        self.events.sort()
        done = timeline.get('done') is not None
        self.last_blown = list(timeline['order']) if done else []
        self.timeline = timeline
        return timeline

    def advance(self, cycle, loading=False):
        """State in 'cycle': every event due by then is applied."""
        while self.events and self.events[0][0] <= cycle:
            _, _, kind, args = self.events.pop(0)
            if kind == 'blow':
                bit, dead = args
                self.pulses += 1
                if not dead and bit not in self.stuck:
                    self.bits[bit] = 1
            elif kind == 'end':
                self.end = args[0]
            elif kind == 'full':
                self.end = args[0]
                self.status |= 1 << FS_FULL
            elif kind == 'done':
                index, expected = args
                readback = self.slot_read(index)
                if readback != expected:
                    self.status |= 1 << FS_VERIFY

                # A slot that reads back blank stays the end of the list,
                # because a load stops there and would never reach a record
                # behind it.
                self.end = index + 1 if readback else index
                self.slot = index
                self.status |= 1 << FS_DONE
        self.busy = int(loading or cycle <= self.busy_last)

    def program(self, interrupt_after=None):
        """PROGRAM of FUSE_NODE and FUSE_REC, run to its end. With
        'interrupt_after', a reset ends it after that many bits are blown."""
        timeline = self.start_program(0)
        if interrupt_after is not None:
            blows = [ev for ev in self.events if ev[2] == 'blow']
            self.events = blows[:interrupt_after]
            self.last_blown = [ev[3][0] for ev in self.events]
        self.advance(timeline['busy_last'] + 1)
        return timeline
