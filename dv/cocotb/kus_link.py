# Python link partner for the switch's PHY streams

import collections
import logging
import random

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp, DllpType, FcType
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp

# Segment layout of seg_t, data in the low bits
SEG_DATA_BITS = 256
SEG_BITS = 264
SEG_DATA_MASK = (1 << SEG_DATA_BITS) - 1
SEG_MASK = (1 << SEG_BITS) - 1
NULLIFY_BIT = 256
LAST_DW_SHIFT = 257
EOP_BIT = 260
DLLP_BIT = 261
SOP_BIT = 262
VALID_BIT = 263
BEAT_SEGS = 4
SEQ_MOD = 4096

# Receive DW layout of rx_dw_t: valid, tlp, dllp, eop, nullify, then the DW in the low bits
DW_BITS = 37
DW_NULLIFY_BIT = 32
DW_EOP_BIT = 33
DW_DLLP_BIT = 34
DW_TLP_BIT = 35
DW_VALID_BIT = 36
SEG_DWS = 8
BEAT_DWS = BEAT_SEGS * SEG_DWS
FAULTS_LOGGED = 30

# Link rates in bytes per 600 MHz cycle and lane, after 8b/10b or 128b/130b
LANE_BYTES_PER_CYCLE = {
    1: 2.5e9 * 8 / 10 / 8 / 600e6,
    2: 5e9 * 8 / 10 / 8 / 600e6,
    3: 8e9 * 128 / 130 / 8 / 600e6,
    4: 16e9 * 128 / 130 / 8 / 600e6,
    5: 32e9 * 128 / 130 / 8 / 600e6,
}

# Scale field of FC DLLPs: code to shift of the credit value
SCALE_SHIFT = {0: 0, 1: 0, 2: 2, 3: 4}

FC_TYPES = (FcType.P, FcType.NP, FcType.CPL)
INIT_FC1 = {FcType.P: DllpType.INIT_FC1_P, FcType.NP: DllpType.INIT_FC1_NP,
            FcType.CPL: DllpType.INIT_FC1_CPL}
INIT_FC2 = {FcType.P: DllpType.INIT_FC2_P, FcType.NP: DllpType.INIT_FC2_NP,
            FcType.CPL: DllpType.INIT_FC2_CPL}
UPDATE_FC = {FcType.P: DllpType.UPDATE_FC_P, FcType.NP: DllpType.UPDATE_FC_NP,
             FcType.CPL: DllpType.UPDATE_FC_CPL}
FC_TYPE_OF = {}
for _fc_type in FC_TYPES:
    FC_TYPE_OF[INIT_FC1[_fc_type]] = (_fc_type, 1)
    FC_TYPE_OF[INIT_FC2[_fc_type]] = (_fc_type, 2)
    FC_TYPE_OF[UPDATE_FC[_fc_type]] = (_fc_type, 0)


def _make_lcrc_table():
    table = []
    for value in range(256):
        crc = value
        for _ in range(8):
            crc = (crc >> 1) ^ 0xEDB88320 if crc & 1 else crc >> 1
        table.append(crc)
    return table


LCRC_TABLE = _make_lcrc_table()


def lcrc(seq, tlp_bytes):
    """Return the four LCRC bytes of a TLP in link order.

    The PCIe base specification defines the LCRC as the CRC with polynomial
    04C11DB7h and seed FFFFFFFFh over the sequence number bytes (bits 15:12
    zero) and the TLP, each byte taken bit 0 first, with the remainder
    complemented. The table runs that bit order, so the remainder's x^31 term
    lands in bit 0 of the first LCRC byte, the same mapping that cocotbext-pcie
    uses for the DLLP CRC.
    """
    crc = 0xFFFFFFFF
    for value in bytes(((seq >> 8) & 0x0F, seq & 0xFF)) + bytes(tlp_bytes):
        crc = (crc >> 8) ^ LCRC_TABLE[(crc ^ value) & 0xFF]
    return ((~crc) & 0xFFFFFFFF).to_bytes(4, "little")


def make_segment(data, sop=False, dllp=False, eop=False, last_dw=0, nullify=False):
    seg = (data & SEG_DATA_MASK) | (1 << VALID_BIT)
    if sop:
        seg |= 1 << SOP_BIT
    if dllp:
        seg |= 1 << DLLP_BIT
    if eop:
        seg |= (1 << EOP_BIT) | ((last_dw & 7) << LAST_DW_SHIFT)
        if nullify:
            seg |= 1 << NULLIFY_BIT
    return seg


def dllp_segments(dllp):
    return [make_segment(int.from_bytes(dllp.pack_crc(), "little"), sop=True, dllp=True,
                         eop=True, last_dw=1)]


def tlp_frame_segments(seq, tlp_bytes):
    length_dw = len(tlp_bytes) // 4 + 2
    framing = (seq & 0xFFF) | (length_dw << 16)
    frame = framing.to_bytes(4, "little") + bytes(tlp_bytes) + lcrc(seq, tlp_bytes)
    segments = []
    count = (len(frame) + 31) // 32
    for index in range(count):
        chunk = frame[32 * index:32 * index + 32]
        last = index == count - 1
        segments.append(make_segment(int.from_bytes(chunk, "little"), sop=index == 0,
                                     eop=last, last_dw=(length_dw - 1) % 8))
    return segments


def make_dw(data, tlp=False, dllp=False, eop=False, nullify=False):
    dw = (data & 0xFFFFFFFF) | (1 << DW_VALID_BIT)
    if tlp:
        dw |= 1 << DW_TLP_BIT
    if dllp:
        dw |= 1 << DW_DLLP_BIT
    if eop:
        dw |= 1 << DW_EOP_BIT
        if nullify:
            dw |= 1 << DW_NULLIFY_BIT
    return dw


def packet_dws(segments):
    """Return the receive-stream DWs of a packet held as segments"""
    first = segments[0]
    if first >> SOP_BIT & 1 and first >> DLLP_BIT & 1:
        image = (first & SEG_DATA_MASK).to_bytes(32, "little")
        return [make_dw(int.from_bytes(image[0:4], "little"), dllp=True),
                make_dw(int.from_bytes(image[4:6], "little"), eop=True)]
    data = b"".join((seg & SEG_DATA_MASK).to_bytes(32, "little") for seg in segments)
    length_dw = int.from_bytes(data[0:4], "little") >> 16 & 0x7FF
    nullify = bool(segments[-1] >> NULLIFY_BIT & 1)
    return [make_dw(int.from_bytes(data[4 * k:4 * k + 4], "little"), tlp=k == 0,
                    eop=k == length_dw - 1, nullify=nullify)
            for k in range(length_dw)]


def describe(tlp_bytes):
    """Return a short text for a TLP: Fmt and Type, bytes 4 to 11, and the payload size"""
    header_bytes = 16 if tlp_bytes[0] & 0x20 else 12
    return "fmt_type %02x len %d hdr %s payload %d bytes" % (
        tlp_bytes[0], ((tlp_bytes[2] & 3) << 8) | tlp_bytes[3], tlp_bytes[4:header_bytes].hex(),
        len(tlp_bytes) - header_bytes)


def render_bytes(bits):
    """Show a bit string, most significant bit first, as bytes from byte 0, xx where unknown"""
    out = []
    for end in range(len(bits), 0, -8):
        chunk = bits[max(end - 8, 0):end]
        try:
            out.append("%02x" % int(chunk, 2))
        except ValueError:
            out.append("xx")
    return " ".join(out)


class PartnerLimit:
    """Credit limit of one header or data counter that the switch advertised"""

    def __init__(self, base_bits):
        self.base_bits = base_bits
        self.infinite = False
        self.shift = 0
        self.width = base_bits
        self.limit = 0
        self.consumed = 0
        self.initial = 0

    def init(self, field, scale):
        self.infinite = field == 0
        self.shift = SCALE_SHIFT[scale]
        self.width = self.base_bits + self.shift
        self.limit = field << self.shift
        self.initial = self.limit
        self.consumed = 0

    def update(self, field):
        if not self.infinite:
            self.limit = field << self.shift

    def covers(self, count):
        if self.infinite:
            return True
        modulus = 1 << self.width
        return (self.limit - (self.consumed + count)) % modulus <= modulus // 2

    def consume(self, count):
        if not self.infinite:
            self.consumed = (self.consumed + count) % (1 << self.width)

    def available(self):
        return (self.limit - self.consumed) % (1 << self.width)

    def returned(self):
        """Tell whether every consumed credit came back, to within the scale unit"""
        if self.infinite:
            return True
        return 0 <= self.initial - self.available() < 1 << self.shift


class LocalAllocation:
    """Credits that this partner advertises for one header or data counter"""

    def __init__(self, base_bits, initial):
        self.base_bits = base_bits
        self.initial = initial
        self.allocated = initial
        self.received = 0
        self.code = 0
        self.shift = 0

    def choose_scale(self, scaled):
        limit = 1 << (self.base_bits - 1)
        if not scaled:
            self.code, self.shift = 0, 0
            self.initial = min(self.initial, limit - 1)
        elif self.initial < limit:
            self.code, self.shift = 1, 0
        elif self.initial >> 2 < limit:
            self.code, self.shift = 2, 2
        else:
            self.code, self.shift = 3, 4
        self.initial = (self.initial >> self.shift) << self.shift
        self.allocated = self.initial
        self.received = 0

    def field(self):
        if self.initial == 0:
            return 0
        return (self.allocated >> self.shift) & ((1 << self.base_bits) - 1)


class LinkPartner:
    """Data link layer of the device at the far end of one switch port.

    The partner exchanges TLPs with a cocotbext-pcie SimPort (model_port) on
    one side and with the switch's PHY segment stream on the other.
    """

    def __init__(self, name, port, stack, first_seg, seg_count, credits,
                 ack_latency=40, replay_limit=2400, fc_init_period=600,
                 update_delay=30, update_keepalive=800, feature_period=600,
                 idle_pct=20, seed=1):
        self.name = name
        self.idle_pct = idle_pct
        self.random = random.Random(seed * 1000 + port)
        self.rx_dws = []
        self.port = port
        self.stack = stack
        self.first_seg = first_seg
        self.seg_count = seg_count
        self.log = logging.getLogger(f"cocotb.link.{name}")

        self.ack_latency = ack_latency
        self.replay_limit = replay_limit
        self.fc_init_period = fc_init_period
        self.update_delay = update_delay
        self.update_keepalive = update_keepalive
        self.feature_period = feature_period
        self.credit_request = credits

        self.failures = []
        self.messages = []
        self.stats = collections.Counter()
        self.cycle = 0

        self.model_port = SimPort(fc_init=[[0] * 6] * 8)
        self.model_port.rx_handler = self._from_model
        self.to_switch = collections.deque()
        self.to_model = Queue()
        cocotb.start_soon(self._deliver_to_model())

        self.speed = 5
        self.width = 16
        self.link_up = False
        self._reset_dll()

    # Model side

    async def _from_model(self, tlp):
        self.to_switch.append(tlp)
        tlp.release_fc()

    async def _deliver_to_model(self):
        while True:
            tlp, fc_type, data_credits = await self.to_model.get()
            await self.model_port.send(tlp)
            self._release(fc_type, data_credits)

    # Link state

    def _reset_dll(self):
        self.state = "down"
        self.next_tx_seq = 0
        self.ackd_seq = SEQ_MOD - 1
        self.retry = collections.deque()
        self.replay_queue = collections.deque()
        self.replay_timer = None
        self.replay_num = 0
        self.next_rcv_seq = 0
        self.nak_scheduled = False
        self.ack_timer = None
        self.ack_now = False
        self.nak_now = False
        self.current = []
        self.frame = []
        self.pace = 0.0
        self.fc_queue = collections.deque()
        self.feature_queue = collections.deque()
        self.feature_timer = 0
        self.remote_feature_valid = False
        self.remote_feature = 0
        self.scaled = False
        self.fc_timer = 0
        self.recorded = {}
        self.partner_limit = {t: (PartnerLimit(8), PartnerLimit(12)) for t in FC_TYPES}
        self.partner_scale = {}
        self.local = {t: (LocalAllocation(8, self.credit_request[t][0]),
                          LocalAllocation(12, self.credit_request[t][1])) for t in FC_TYPES}
        self.update_timer = {t: None for t in FC_TYPES}
        self.keepalive_timer = 0

    def set_link(self, up):
        if up and not self.link_up:
            self.log.info("PL_LinkUp rises, DL_Feature starts")
            self._reset_dll()
            self.state = "feature"
            self.feature_timer = 0
        elif not up and self.link_up:
            self.log.info("PL_LinkUp falls")
            if self.state != "down":
                self.fail("link went down in state %s" % self.state)
            self._reset_dll()
        self.link_up = up

    def fail(self, text):
        message = f"{self.name}: cycle {self.cycle}: {text}"
        if len(self.failures) < FAULTS_LOGGED:
            self.log.error(message)
        self.failures.append(message)

    @property
    def active(self):
        return self.state == "active"

    def idle(self):
        return (not self.retry and not self.replay_queue and not self.to_switch
                and not self.current and self.ack_timer is None)

    # Credits

    def _release(self, fc_type, data_credits):
        header, data = self.local[fc_type]
        header.allocated += 1
        data.allocated += data_credits
        if self.state == "active" and self.update_timer[fc_type] is None:
            self.update_timer[fc_type] = self.update_delay

    def _fc_dllp(self, dllp_type, fc_type):
        header, data = self.local[fc_type]
        dllp = Dllp()
        dllp.type = dllp_type
        dllp.vc = 0
        dllp.hdr_scale = header.code
        dllp.hdr_fc = header.field()
        dllp.data_scale = data.code
        dllp.data_fc = data.field()
        return dllp

    def _queue_fc_set(self, table):
        for fc_type in FC_TYPES:
            self.fc_queue.append(self._fc_dllp(table[fc_type], fc_type))

    def _enter_init(self):
        self.scaled = bool(self.remote_feature_valid and self.remote_feature & 1)
        self.log.info("DL_Init starts, Scaled FC %s", "in use" if self.scaled else "not in use")
        for fc_type in FC_TYPES:
            for counter in self.local[fc_type]:
                counter.choose_scale(self.scaled)
        self.state = "init1"
        self.fc_timer = 0

    def _enter_active(self):
        self.log.info("DL_Active")
        self.state = "active"
        self.keepalive_timer = self.update_keepalive

    # Received DLLPs

    def _on_dllp(self, raw):
        try:
            dllp = Dllp.unpack_crc(raw)
        except Exception as error:
            self.fail("DLLP %s rejected: %s" % (raw.hex(), error))
            return
        self.stats["dllp_rx"] += 1
        kind = dllp.type
        if kind in (DllpType.ACK, DllpType.NAK):
            self._on_acknak(dllp.seq, kind == DllpType.NAK)
        elif kind == DllpType.DATA_LINK_FEATURE:
            self._on_feature(dllp)
        elif kind in FC_TYPE_OF:
            self._on_fc(dllp)
        elif kind == DllpType.NOP:
            pass
        else:
            self.fail("unexpected DLLP %r" % dllp)

    def _on_feature(self, dllp):
        first = not self.remote_feature_valid
        self.remote_feature_valid = True
        self.remote_feature = dllp.feature_support
        self.stats["feature_rx"] += 1
        if self.state == "feature":
            if first:
                self.feature_queue.append(self._feature_dllp())
            if dllp.feature_ack:
                self._enter_init()

    def _feature_dllp(self):
        dllp = Dllp()
        dllp.type = DllpType.DATA_LINK_FEATURE
        dllp.feature_support = 1
        dllp.feature_ack = self.remote_feature_valid
        return dllp

    def _on_fc(self, dllp):
        fc_type, phase = FC_TYPE_OF[dllp.type]
        if self.state == "feature" and phase == 1:
            self._enter_init()
        if self.state in ("down", "feature"):
            return
        if self.scaled and (dllp.hdr_scale == 0 or dllp.data_scale == 0):
            self.fail("FC DLLP without scale while Scaled FC is in use: %r" % dllp)
        if not self.scaled and (dllp.hdr_scale != 0 or dllp.data_scale != 0):
            self.fail("FC DLLP with scale while Scaled FC is not in use: %r" % dllp)

        if self.state == "init1":
            if phase in (1, 2) and fc_type not in self.recorded:
                header, data = self.partner_limit[fc_type]
                header.init(dllp.hdr_fc, int(dllp.hdr_scale))
                data.init(dllp.data_fc, int(dllp.data_scale))
                self.partner_scale[fc_type] = (int(dllp.hdr_scale), int(dllp.data_scale))
                self.recorded[fc_type] = (header.initial, data.initial)
                self.log.info("switch credits %s: %d headers, %d data (scale codes %d, %d)",
                              fc_type.name, header.initial, data.initial,
                              dllp.hdr_scale, dllp.data_scale)
            if len(self.recorded) == len(FC_TYPES):
                self.state = "init2"
                self.fc_timer = 0
        elif self.state == "init2":
            if phase in (0, 2):
                self._enter_active()
        if self.state == "active" and phase == 0:
            header, data = self.partner_limit[fc_type]
            if (int(dllp.hdr_scale), int(dllp.data_scale)) != self.partner_scale[fc_type]:
                self.fail("UpdateFC scale differs from InitFC: %r" % dllp)
            header.update(dllp.hdr_fc)
            data.update(dllp.data_fc)
            self.stats["updatefc_rx"] += 1

    def _on_acknak(self, seq, nak):
        if self.state != "active":
            self.fail("Ack or Nak before DL_Active")
            return
        outstanding = (self.next_tx_seq - 1 - self.ackd_seq) % SEQ_MOD
        offset = (seq - self.ackd_seq) % SEQ_MOD
        if offset > outstanding:
            self.fail("%s %d outside the range %d to %d" % ("Nak" if nak else "Ack", seq,
                      self.ackd_seq, (self.next_tx_seq - 1) % SEQ_MOD))
            return
        for _ in range(offset):
            self.retry.popleft()
        self.ackd_seq = seq
        if offset:
            self.stats["acked"] += offset
            self.replay_num = 0
            self.replay_timer = self.replay_limit if self.retry else None
        if nak:
            self.stats["nak_rx"] += 1
            self.fail("Nak %d received" % seq)
            self._start_replay()

    def _start_replay(self):
        if not self.retry:
            return
        self.stats["replays"] += 1
        self.replay_num += 1
        if self.replay_num == 4:
            self.fail("REPLAY_NUM rolled over")
            self.replay_num = 0
        self.replay_queue = collections.deque(segments for _, segments in self.retry)
        self.replay_timer = self.replay_limit

    # Received TLPs

    def _on_frame(self, segments):
        data = b"".join((seg & SEG_DATA_MASK).to_bytes(32, "little") for seg in segments)
        last = segments[-1]
        nullify = bool(last >> NULLIFY_BIT & 1)
        last_dw = last >> LAST_DW_SHIFT & 7
        framing = int.from_bytes(data[0:4], "little")
        seq = framing & 0xFFF
        length_dw = framing >> 16 & 0x7FF
        seen_dw = 8 * (len(segments) - 1) + last_dw + 1
        if length_dw != seen_dw or length_dw < 5:
            self.fail("frame length field %d DW, frame carries %d DW" % (length_dw, seen_dw))
            return
        tlp_bytes = data[4:4 * length_dw - 4]
        crc = data[4 * length_dw - 4:4 * length_dw]
        good = lcrc(seq, tlp_bytes)
        if nullify:
            self.stats["nullified_rx"] += 1
            if crc != bytes(b ^ 0xFF for b in good):
                self.fail("nullified frame without inverted LCRC")
            return
        if self.state not in ("init2", "active"):
            self.fail("TLP received in state %s" % self.state)
            return
        if crc != good:
            self.fail("bad LCRC on TLP seq %d: %s, expected %s" % (seq, crc.hex(), good.hex()))
            if not self.nak_scheduled:
                self.nak_scheduled = True
                self.nak_now = True
            return
        if seq == self.next_rcv_seq:
            if self.state == "init2":
                self._enter_active()
            self.next_rcv_seq = (seq + 1) % SEQ_MOD
            self.nak_scheduled = False
            if self.ack_timer is None:
                self.ack_timer = self.ack_latency
            self.stats["tlp_rx"] += 1
            self.log.info("rx seq %d: %s", seq, describe(tlp_bytes))
            self._accept(tlp_bytes)
        elif 1 <= (self.next_rcv_seq - seq) % SEQ_MOD <= 2048:
            self.stats["duplicate_rx"] += 1
            self.ack_now = True
        else:
            self.fail("sequence gap: got %d, expected %d" % (seq, self.next_rcv_seq))
            if not self.nak_scheduled:
                self.nak_scheduled = True
                self.nak_now = True

    def _accept(self, tlp_bytes):
        fmt_type = tlp_bytes[0]
        try:
            tlp = Tlp.unpack(tlp_bytes)
        except Exception as error:
            tlp = None
            if fmt_type >> 3 & 3 != 2:
                self.fail("TLP %s not decoded: %s" % (tlp_bytes.hex(), error))
                return
        if tlp is not None:
            fc_type = tlp.get_fc_type()
            data_credits = tlp.get_data_credits()
        else:
            fc_type = FcType.P
            data_credits = (len(tlp_bytes) - 16 + 15) // 16
        header, data = self.local[fc_type]
        header.received += 1
        data.received += data_credits
        if header.initial and header.received > header.allocated:
            self.fail("switch overran %s header credits" % fc_type.name)
        if data.initial and data.received > data.allocated:
            self.fail("switch overran %s data credits" % fc_type.name)

        # Keep messages here, since the cocotbext-pcie models take no messages
        if fmt_type >> 3 & 3 == 2:
            self.messages.append(bytes(tlp_bytes))
            self.log.info("message received: %s", tlp_bytes.hex())
            self._release(fc_type, data_credits)
            return
        self.to_model.put_nowait((tlp, fc_type, data_credits))

    # PHY interface, called once per cycle

    def receive(self, segments):
        for seg in segments:
            if not seg >> VALID_BIT & 1:
                if self.frame:
                    self.fail("idle segment inside a frame")
                    self.frame = []
                continue
            sop = seg >> SOP_BIT & 1
            eop = seg >> EOP_BIT & 1
            if sop and seg >> DLLP_BIT & 1:
                if self.frame:
                    self.fail("DLLP inside a frame")
                    self.frame = []
                if not eop or (seg >> LAST_DW_SHIFT & 7) != 1:
                    self.fail("DLLP segment without eop and last_dw 1")
                self._on_dllp((seg & SEG_DATA_MASK).to_bytes(32, "little")[0:6])
                continue
            if sop:
                if self.frame:
                    self.fail("sop inside a frame")
                self.frame = [seg]
            elif not self.frame:
                self.fail("segment outside a frame")
                continue
            else:
                self.frame.append(seg)
            if eop:
                frame, self.frame = self.frame, []
                self._on_frame(frame)

    def receive_dws(self, dws):
        """Take DWs packed as on the switch's receive stream, for a partner joined back to back"""
        for dw in dws:
            if not dw >> DW_VALID_BIT & 1:
                if self.rx_dws:
                    self.fail("idle DW inside a frame")
                    self.rx_dws = []
                continue
            if dw >> DW_TLP_BIT & 1 or dw >> DW_DLLP_BIT & 1:
                if self.rx_dws:
                    self.fail("packet start inside a frame")
                self.rx_dws = [dw]
            elif not self.rx_dws:
                self.fail("DW outside a frame")
                continue
            else:
                self.rx_dws.append(dw)
            if not dw >> DW_EOP_BIT & 1:
                continue
            packet, self.rx_dws = self.rx_dws, []
            image = b"".join((d & 0xFFFFFFFF).to_bytes(4, "little") for d in packet)
            if packet[0] >> DW_DLLP_BIT & 1:
                if len(packet) != 2:
                    self.fail("DLLP of %d DWs" % len(packet))
                    continue
                self._on_dllp(image[0:6])
                continue
            segments = []
            count = (len(image) + 31) // 32
            for index in range(count):
                segments.append(make_segment(
                    int.from_bytes(image[32 * index:32 * index + 32], "little"),
                    sop=index == 0, eop=index == count - 1, last_dw=(len(packet) - 1) % 8,
                    nullify=bool(dw >> DW_NULLIFY_BIT & 1)))
            self._on_frame(segments)

    def tick(self):
        self.cycle += 1
        self.pace = min(self.pace + LANE_BYTES_PER_CYCLE[self.speed] * self.width, 256.0)
        if self.state == "down":
            return

        if self.state == "feature":
            if self.feature_timer == 0:
                self.feature_queue.append(self._feature_dllp())
                self.feature_timer = self.feature_period
            self.feature_timer -= 1
        elif self.state in ("init1", "init2"):
            if self.fc_timer == 0:
                self._queue_fc_set(INIT_FC1 if self.state == "init1" else INIT_FC2)
                self.fc_timer = self.fc_init_period
            self.fc_timer -= 1
        else:
            for fc_type in FC_TYPES:
                if self.update_timer[fc_type] is not None:
                    self.update_timer[fc_type] -= 1
                    if self.update_timer[fc_type] <= 0:
                        self.update_timer[fc_type] = None
                        self.fc_queue.append(self._fc_dllp(UPDATE_FC[fc_type], fc_type))
            self.keepalive_timer -= 1
            if self.keepalive_timer <= 0:
                self._queue_fc_set(UPDATE_FC)
                self.keepalive_timer = self.update_keepalive

        if self.ack_timer is not None:
            self.ack_timer -= 1
            if self.ack_timer <= 0:
                self.ack_timer = None
                if not self.nak_scheduled:
                    self.ack_now = True

        if self.replay_timer is not None:
            self.replay_timer -= 1
            if self.replay_timer <= 0:
                self.fail("REPLAY_TIMER expired with %d TLPs unacknowledged" % len(self.retry))
                self.stats["replay_timeouts"] += 1
                self._start_replay()

    def _next_packet(self):
        if self.nak_now:
            self.nak_now = False
            self.stats["nak_tx"] += 1
            return dllp_segments(Dllp.create_nak((self.next_rcv_seq - 1) % SEQ_MOD))
        if self.ack_now:
            self.ack_now = False
            self.ack_timer = None
            self.stats["ack_tx"] += 1
            return dllp_segments(Dllp.create_ack((self.next_rcv_seq - 1) % SEQ_MOD))
        if self.replay_queue:
            self.stats["replayed_tlps"] += 1
            return self.replay_queue.popleft()
        if self.fc_queue:
            self.stats["fc_tx"] += 1
            return dllp_segments(self.fc_queue.popleft())
        if self.state == "active" and self.to_switch and len(self.retry) < 2048:
            tlp = self.to_switch[0]
            fc_type = tlp.get_fc_type()
            header, data = self.partner_limit[fc_type]
            data_credits = tlp.get_data_credits()
            if header.covers(1) and data.covers(data_credits):
                self.to_switch.popleft()
                header.consume(1)
                data.consume(data_credits)
                seq = self.next_tx_seq
                self.next_tx_seq = (seq + 1) % SEQ_MOD
                segments = tlp_frame_segments(seq, tlp.pack())
                self.retry.append((seq, segments))
                if self.replay_timer is None:
                    self.replay_timer = self.replay_limit
                self.stats["tlp_tx"] += 1
                self.log.info("tx seq %d: %s", seq, describe(tlp.pack()))
                return segments
            self.stats["credit_stall_cycles"] += 1
        if self.feature_queue:
            return dllp_segments(self.feature_queue.popleft())
        return None

    def transmit(self):
        """Return the DWs of the next receive beat of this slot, packed as the PHY finds them.

        Packets follow one another on any DW, some after a few idle DWs, and run on without a
        gap once started.
        """
        out = []
        while len(out) < SEG_DWS * self.seg_count:
            if self.current:
                take = SEG_DWS * self.seg_count - len(out)
                out.extend(self.current[:take])
                self.current = self.current[take:]
                continue
            if self.state == "down" or self.pace < 0:
                break
            packet = self._next_packet()
            if packet is None:
                break
            dws = packet_dws(packet)
            self.pace -= 4 * len(dws)
            if self.random.randrange(100) < self.idle_pct:
                dws = [0] * self.random.randint(1, 3) + dws
            self.current = dws
        return out


class SwitchPhy:
    """PHY model of the switch's ports: link state, pacing, the receive DW stream and the
    transmit segment stream"""

    def __init__(self, dut, partners, speed=5, width=16, train_cycles=64):
        self.dut = dut
        self.partners = partners
        self.speed = speed
        self.width = width
        self.train_cycles = train_cycles
        self.cycle = 0
        self.failures = []
        self.log = logging.getLogger("cocotb.phy")
        self.ready_pace = {p.port: 0.0 for p in partners}
        self.ready = {p.port: False for p in partners}
        self.train = {p.port: 0 for p in partners}
        self.last_rx = None
        self.last_ready = None
        self.last_linkup = None
        self.seen_retrain = 0
        self.seen_hot_reset = 0
        self.reset_done = False
        self.reported = set()

    def drive_idle(self):
        dut = self.dut
        dut.i_phy_rx_beat.value = 0
        dut.i_phy_tx_ready.value = 0
        dut.i_pl_linkup.value = 0
        dut.i_pl_speed.value = 0
        dut.i_pl_width.value = 0
        dut.i_pl_l1.value = 0
        dut.i_pl_recovered.value = 0
        dut.i_pl_hot_reset.value = 0

    def fail(self, text):
        message = f"phy: cycle {self.cycle}: {text}"
        if len(self.failures) < FAULTS_LOGGED:
            self.log.error(message)
        self.failures.append(message)

    def _segment_value(self, partner, index, text):
        """Convert one segment, with X or Z allowed only in bytes that carry nothing"""
        if text[0] == "0":
            return 0
        try:
            flags = int(text[:SEG_BITS - SEG_DATA_BITS], 2)
        except ValueError:
            self.fail_once("xflags_%d_%d" % (partner.port, index),
                           "port %d segment %d flags carry X or Z: %s"
                           % (partner.port, index, text[:8]))
            return 0
        used_bits = SEG_DATA_BITS
        if flags >> (DLLP_BIT - SEG_DATA_BITS) & 1 and flags >> (SOP_BIT - SEG_DATA_BITS) & 1:
            used_bits = 48
        elif flags >> (EOP_BIT - SEG_DATA_BITS) & 1:
            used_bits = 32 * ((flags >> (LAST_DW_SHIFT - SEG_DATA_BITS) & 7) + 1)
        data_text = text[SEG_BITS - SEG_DATA_BITS:]
        used = data_text[SEG_DATA_BITS - used_bits:]
        try:
            data = int(used, 2)
        except ValueError:
            self.fail("port %d segment %d carries X or Z in its used bytes: %s"
                      % (partner.port, index, render_bytes(used)))
            data = int(used.replace("x", "0").replace("z", "0").replace("X", "0")
                       .replace("Z", "0"), 2)
        return flags << SEG_DATA_BITS | data

    def fail_once(self, key, text):
        if key not in self.reported:
            self.reported.add(key)
            self.fail(text)

    def _port_allowed(self, partner):
        dut = self.dut
        if int(dut.o_pl_link_disable.value) >> partner.port & 1:
            return False
        if partner.port == 0:
            return True
        slot = partner.port - 1
        stack_reset = int(dut.o_phy_rst_n.value) >> (partner.stack - 1) & 1
        perst = int(dut.o_hp_perst_n.value) >> slot & 1
        power = int(dut.o_hp_pwr_en.value) >> slot & 1
        return bool(stack_reset and perst and power)

    async def run(self):
        dut = self.dut
        speed_bits = 0
        width_bits = 0
        for partner in self.partners:
            partner.speed = self.speed
            partner.width = self.width
            speed_bits |= self.speed << (3 * partner.port)
            width_bits |= self.width << (5 * partner.port)
        dut.i_pl_speed.value = speed_bits
        dut.i_pl_width.value = width_bits

        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if not self.reset_done:
                continue

            # Sample the transmit stream of the ports whose ready was high
            tx = None
            for partner in self.partners:
                if not partner.link_up or not self.ready[partner.port]:
                    continue
                if tx is None:
                    tx = str(dut.o_phy_tx_beat.value)
                base = (partner.stack * BEAT_SEGS + partner.first_seg) * SEG_BITS
                segments = []
                for k in range(partner.seg_count):
                    low = base + k * SEG_BITS
                    text = tx[len(tx) - low - SEG_BITS:len(tx) - low]
                    segments.append(self._segment_value(partner, k, text))
                partner.receive(segments)

            retrain = int(dut.o_pl_retrain.value)
            if retrain & ~self.seen_retrain:
                self.fail("retrain requested on ports %s" % bin(retrain))
            self.seen_retrain = retrain
            hot_reset = int(dut.o_pl_hot_reset.value)
            for partner in self.partners:
                if hot_reset >> partner.port & 1 and not self.seen_hot_reset >> partner.port & 1:
                    self.fail("hot reset sent on port %d" % partner.port)
            self.seen_hot_reset = hot_reset

            # Train links whose slot is powered and released
            linkup = 0
            for partner in self.partners:
                if self._port_allowed(partner):
                    self.train[partner.port] += 1
                else:
                    self.train[partner.port] = 0
                up = self.train[partner.port] > self.train_cycles
                partner.set_link(up)
                if up:
                    linkup |= 1 << partner.port

            # Build the receive beats and the transmit readies for the next cycle
            rx = 0
            ready_bits = 0
            for partner in self.partners:
                partner.tick()
                if partner.link_up:
                    base = (partner.stack * BEAT_DWS + partner.first_seg * SEG_DWS) * DW_BITS
                    for k, dw in enumerate(partner.transmit()):
                        rx |= dw << (base + k * DW_BITS)
                pace = self.ready_pace[partner.port] + LANE_BYTES_PER_CYCLE[self.speed] * self.width
                ready = pace >= 32 * partner.seg_count
                if ready:
                    pace -= 32 * partner.seg_count
                self.ready_pace[partner.port] = min(pace, 256.0)
                self.ready[partner.port] = ready
                if ready:
                    for k in range(partner.seg_count):
                        ready_bits |= 1 << (partner.stack * BEAT_SEGS + partner.first_seg + k)

            if rx != self.last_rx:
                dut.i_phy_rx_beat.value = rx
                self.last_rx = rx
            if ready_bits != self.last_ready:
                dut.i_phy_tx_ready.value = ready_bits
                self.last_ready = ready_bits
            if linkup != self.last_linkup:
                dut.i_pl_linkup.value = linkup
                self.last_linkup = linkup
