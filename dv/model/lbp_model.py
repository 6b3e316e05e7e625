# ============================================================================
# lbp_model.py : bit-exact transaction model of the decoder
# ============================================================================

import math
import zlib
from dataclasses import dataclass, field

import numpy as np
import scipy.sparse as sparse

# ============================================================================
# Builds and constants
# ============================================================================


@dataclass(frozen=True)
class Build:
    name: str
    lanes: int
    banks: int
    vars: int
    checks: int
    edges: int
    planes: int = 8
    entries: int = 16
    iter_addresses: int = 256
    total_addresses: int = 512

    @property
    def steps(self):
        return self.vars // 64

    @property
    def plane_size(self):
        return self.banks * self.entries

    @property
    def segment_words(self):
        return 1 + 2 * self.lanes

    def build_register(self):
        return self.lanes | (self.vars // 64) << 8 | (self.checks // 64) << 16 | REVISION << 24


SMALL = Build("small", lanes=8, banks=8, vars=1024, checks=256, edges=6144)
LARGE = Build("large", lanes=32, banks=32, vars=4096, checks=1024, edges=24576)
BUILDS = {"small": SMALL, "large": LARGE}

MSG_MAX = 127
POST_MAX = 2047
REVISION = 0x10  # release 1.0
ID_VALUE = 0x4C425044
TABLE_MAGIC = 0x5450424C
TABLE_VERSION = 1
HEADER_WORDS = 8
WINDOW_BEATS = 32
LFSR_TAPS = 0x80200003
MAX_LEGS = 16
V_MAX = 64
OSD_ORDER_MAX = 16
OSD_UNSAT_MAX = 64
DEC_OSD_RESET = 0x40100100

# Register offsets
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_ERR_STATUS = 0x018
REG_ERR_FIRST = 0x01C
REG_LOAD_ADDR = 0x020
REG_LOAD_WORDS = 0x024
REG_DEC_NORM = 0x030
REG_DEC_MODE = 0x034
REG_DEC_GAMMA = 0x038
REG_DEC_OSD = 0x03C
REG_DEC_CAP0 = 0x040
REG_JOB_ID = 0x050
REG_JOB_WINDOWS = 0x054
REG_JOB_SEED = 0x058
REG_JOB_FLAGS = 0x05C
REG_STAT_JOB = 0x080
REG_STAT_WINDOWS = 0x084
REG_STAT_ITERS = 0x088
REG_STAT_LEGS = 0x08C
REG_STAT_SAT = 0x090
REG_STAT_FAIL = 0x094
REG_STAT_OSD_RUN = 0x0A8
REG_STAT_OSD_SAT = 0x0AC
REG_BACKLOG = 0x0B0

CTRL_LOAD = 1
CTRL_SWAP = 2
CTRL_PUSH = 4

STATUS_JOB_ACTIVE = 1 << 0
STATUS_LOAD_BUSY = 1 << 1
STATUS_SHADOW_VALID = 1 << 2
STATUS_ACTIVE_VALID = 1 << 3
STATUS_SWAP_PENDING = 1 << 4

IRQ_JOB_DONE = 1 << 0
IRQ_JOB_ERROR = 1 << 1
IRQ_LOAD_DONE = 1 << 2
IRQ_LOAD_ERROR = 1 << 3
IRQ_SWAP_DONE = 1 << 4

# Sticky error bits (ERR_FIRST reports the bit index plus one)
ERR_CONFLICT = 0
ERR_WATCHDOG = 1
ERR_FRAMING = 2
ERR_QUEUE_FULL = 3
ERR_BAD_DESCRIPTOR = 4
ERR_HEADER = 5
ERR_PRIOR = 6
ERR_CRC = 7
ERR_RRESP = 8
ERR_SWAP_REJECTED = 9
ERR_LOAD_REJECTED = 10

# Job error codes in record beat 2
CODE_CONFLICT = 1
CODE_WATCHDOG = 2
CODE_FRAMING = 3

# Group descriptor bits
DESC_FIRST = 1
DESC_LAST = 2
DESC_LAYER = 4

ORDER_LAYERED = 0
ORDER_FLOODING = 1

# Post-processor outcome in record beat 0
OSD_NOT_RUN = 0
OSD_SKIPPED = 1
OSD_INCONSISTENT = 2
OSD_SOLVED = 3
OSD_NOT_BETTER = 4

# ============================================================================
# Number formats
# ============================================================================


def sat(values, limit):
    return np.clip(values, -limit, limit)


def rnd_shift(values, shift):
    """rnd(x / 2^shift), half away from zero, on integer arrays."""
    values = np.asarray(values, dtype=np.int64)
    half = 1 << (shift - 1)
    return np.where(values >= 0, (values + half) >> shift, -((-values + half) >> shift))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def crc32_words(words):
    data = b"".join(int(word).to_bytes(8, "little") for word in words)
    return zlib.crc32(data) & 0xFFFFFFFF


# ============================================================================
# Physical numbering and sweep order
# ============================================================================


def physical_id(build, plane, bank, entry):
    return plane * build.plane_size + bank * build.entries + entry


def sweep_position_ids(build):
    """Physical ID of sweep position k of step s, as an array [s, k]."""
    step = np.arange(build.steps)[:, None]
    position = np.arange(64)[None, :]
    plane = position // 8
    bank = (step // 16) * 8 + position % 8
    entry = step % 16
    return physical_id(build, plane, bank, entry)


def sweep_index(variables):
    """Sweep index 64 x s + k of every physical ID of a build with this many variables."""
    banks = variables // (8 * 16)
    ids = np.arange(variables)
    plane = ids // (banks * 16)
    bank = (ids // 16) % banks
    entry = ids % 16
    return 64 * ((bank // 8) * 16 + entry) + 8 * plane + bank % 8


# ============================================================================
# Decoder settings
# ============================================================================


@dataclass
class Settings:
    norm_a: int = 12
    norm_b: int = 0
    order: int = ORDER_FLOODING
    legs: int = 1
    sol_target: int = 1
    g_min: int = 0
    g_max: int = 0
    caps: list = field(default_factory=lambda: [16] * MAX_LEGS)
    osd_enable: bool = False
    osd_radius: int = 2
    osd_cs_order: int = 16
    osd_max_unsat: int = 64

    def osd_register(self):
        return (int(bool(self.osd_enable)) | ((self.osd_radius - 1) & 1) << 8 | (self.osd_cs_order & 0x1F) << 16
                | (self.osd_max_unsat & 0x7F) << 24)

    def register_values(self, osd=False):
        """Register writes of these settings; DEC_OSD is included only when osd is set.

        The release RTL leaves the DEC_OSD offset unmapped, so cases written
        for it neither write nor read back that register.
        """
        caps = list(self.caps) + [16] * (MAX_LEGS - len(self.caps))
        values = {
            REG_DEC_NORM: (self.norm_a & 0x1F) | (self.norm_b & 0xF) << 8,
            REG_DEC_MODE: (self.order & 1) | ((self.legs - 1) & 0xF) << 8 | (self.sol_target & 0x1F) << 16,
            REG_DEC_GAMMA: (self.g_min & 0xFF) | (self.g_max & 0xFF) << 8,
        }
        if osd:
            values[REG_DEC_OSD] = self.osd_register()
        for word in range(4):
            value = 0
            for lane in range(4):
                value |= (caps[word * 4 + lane] & 0xFF) << (8 * lane)
            values[REG_DEC_CAP0 + 4 * word] = value
        return values

    @classmethod
    def from_registers(cls, values):
        norm = values.get(REG_DEC_NORM, 12)
        mode = values.get(REG_DEC_MODE, 1 | 1 << 16)
        gamma = values.get(REG_DEC_GAMMA, 0)
        osd = values.get(REG_DEC_OSD, DEC_OSD_RESET)
        caps = []
        for word in range(4):
            value = values.get(REG_DEC_CAP0 + 4 * word, 0x10101010)
            caps += [(value >> (8 * lane)) & 0xFF for lane in range(4)]
        return cls(norm_a=norm & 0x1F, norm_b=(norm >> 8) & 0xF, order=mode & 1,
                   legs=((mode >> 8) & 0xF) + 1, sol_target=(mode >> 16) & 0x1F,
                   g_min=signed(gamma & 0xFF, 8), g_max=signed((gamma >> 8) & 0xFF, 8), caps=caps,
                   osd_enable=bool(osd & 1), osd_radius=((osd >> 8) & 1) + 1, osd_cs_order=(osd >> 16) & 0x1F,
                   osd_max_unsat=(osd >> 24) & 0x7F)

    def latched(self):
        """The values the block uses after its register rules."""
        registers = self.register_values(osd=True)
        copy = Settings.from_registers(registers)
        copy.sol_target = min(max(copy.sol_target, 1), 16)
        copy.caps = [max(cap, 1) for cap in copy.caps]
        copy.osd_cs_order = min(copy.osd_cs_order, OSD_ORDER_MAX)
        copy.osd_max_unsat = min(max(copy.osd_max_unsat, 1), OSD_UNSAT_MAX)
        return copy


@dataclass
class Job:
    job_id: int
    windows: int
    seed: int
    dump: bool
    settings: Settings
    context: "Context"


# ============================================================================
# Table image parsing
# ============================================================================


@dataclass
class RowSet:
    """Rows of one section in table order, padded to the longest row.

    layers holds the (first, end) row range of every layer of the section in table order.
    """
    edges: np.ndarray
    mask: np.ndarray
    check: np.ndarray
    weight: np.ndarray
    conflict: bool
    incidence: object = None
    layers: list = None
    _layer_sets: list = field(default=None, repr=False, compare=False)

    @property
    def count(self):
        return self.edges.shape[0]

    def subset(self, first, end):
        edges = self.edges[first:end]
        mask = self.mask[first:end]
        return RowSet(edges, mask, self.check[first:end], self.weight[first:end], self.conflict,
                      incidence_of(edges, mask, self.incidence.shape[0]), [(0, end - first)])

    def layer_sets(self):
        """Row sets of the layers, built once."""
        if self._layer_sets is None:
            layers = self.layers if self.layers is not None else [(0, self.count)]
            self._layer_sets = [self.subset(first, end) for first, end in layers]
        return self._layer_sets


@dataclass
class Context:
    build: Build
    r_d: int
    w: int
    c: int
    l_it: int
    l_cm: int
    words: list
    descriptors: np.ndarray
    priors: np.ndarray
    obs_masks: np.ndarray
    commit: np.ndarray
    iteration: RowSet
    fold: RowSet

    @property
    def beats_per_round(self):
        return (self.r_d + 63) // 64


def image_length(build, l_it, l_cm):
    return HEADER_WORDS + (l_it + l_cm) * build.segment_words + build.steps * 8 + build.steps * 65 + 1


def incidence_of(edges, mask, variables):
    """Sparse map from the padded edge slots of rows to their variables."""
    flat = np.nonzero(mask.reshape(-1))[0]
    return sparse.csr_matrix((np.ones(flat.size, dtype=np.int64), (edges.reshape(-1)[flat], flat)),
                             shape=(variables, mask.size))


def _section_rows(build, descriptors, segments, first, last):
    """Collect rows and layers from segment addresses first..last-1 (segments[a][k] = 128-bit word)."""
    rows = []
    layer_ends = []
    conflict = False
    group = []
    for address in range(first, last):
        words = segments[address]
        for plane in range(build.planes):
            banks = [(words[k] >> (12 * plane + 4)) & (build.banks - 1) for k in range(build.lanes)
                     if (words[k] >> (12 * plane + 11)) & 1]
            if len(banks) != len(set(banks)):
                conflict = True
        # GROUP_FIRST opens a group, dropping the addresses of one left without GROUP_LAST
        if descriptors[address] & DESC_FIRST:
            group = []
        group.append(address)
        if descriptors[address] & DESC_LAST or address == last - 1:
            for lane in range(build.lanes):
                head = segments[group[0]][lane]
                if not (head >> 111) & 1:
                    continue
                edges = []
                for member in group:
                    word = segments[member][lane]
                    for plane in range(build.planes):
                        slot = (word >> (12 * plane)) & 0xFFF
                        if slot >> 11:
                            edges.append(physical_id(build, plane, (slot >> 4) & (build.banks - 1), slot & 0xF))
                rows.append(((head >> 96) & (build.checks - 1), edges))

            # LAYER_LAST counts only on the group's last address, and the section end closes a layer
            if descriptors[address] & DESC_LAYER or address == last - 1:
                layer_ends.append(len(rows))
            group = []
    width = max([len(edges) for _, edges in rows] + [1])
    count = len(rows)
    edge_array = np.zeros((count, width), dtype=np.int64)
    mask = np.zeros((count, width), dtype=bool)
    for index, (_, edges) in enumerate(rows):
        edge_array[index, :len(edges)] = edges
        mask[index, :len(edges)] = True
    check = np.array([check for check, _ in rows], dtype=np.int64)
    layers = [(start, end) for start, end in zip([0] + layer_ends[:-1], layer_ends) if end > start]
    return RowSet(edge_array, mask, check, mask.sum(axis=1), conflict, incidence_of(edge_array, mask, build.vars),
                  layers)


@dataclass
class LoadResult:
    context: object
    errors: list

    @property
    def ok(self):
        return self.context is not None


def parse_image(build, words, load_words=None, rresp_words=()):
    """Load an image as the loader does; returns the context or the ERR_STATUS bits raised."""
    load_words = len(words) if load_words is None else load_words
    words = [int(word) for word in words[:load_words]] + [0] * max(0, load_words - len(words))
    if any(index < load_words for index in rresp_words):
        return LoadResult(None, [ERR_RRESP])
    if load_words < HEADER_WORDS:
        return LoadResult(None, [ERR_HEADER])

    # Header
    word0, word1, word2, word3 = words[:4]
    r_d = word1 & 0x7FF
    w = (word1 >> 16) & 0xFF
    c = (word1 >> 24) & 0xFF
    l_it = word2 & 0x1FF
    l_cm = (word2 >> 16) & 0x1FF
    total = word3 & 0xFFFFFFFF
    header_ok = (word0 & 0xFFFFFFFF == TABLE_MAGIC and (word0 >> 32) & 0xFF == TABLE_VERSION
                 and (word0 >> 40) & 0xFF == build.lanes and 1 <= r_d <= build.checks and w >= 1
                 and 1 <= c <= w and 1 <= l_it <= build.iter_addresses
                 and l_cm <= build.total_addresses - l_it and w * r_d <= build.checks
                 and w * ((r_d + 63) // 64) <= WINDOW_BEATS)
    if header_ok:
        expected = image_length(build, l_it, l_cm)
        header_ok = total == load_words == expected
    if not header_ok:
        return LoadResult(None, [ERR_HEADER])

    # Segments
    errors = []
    position = HEADER_WORDS
    descriptors = np.zeros(l_it + l_cm, dtype=np.int64)
    segments = []
    for address in range(l_it + l_cm):
        descriptors[address] = words[position] & 7
        lane_words = []
        for lane in range(build.lanes):
            low = words[position + 1 + 2 * lane]
            high = words[position + 2 + 2 * lane]
            lane_words.append(low | high << 64)
        segments.append(lane_words)
        position += build.segment_words

    # Priors
    priors = np.zeros(build.vars, dtype=np.int64)
    ids = sweep_position_ids(build)
    for step in range(build.steps):
        for j in range(8):
            word = words[position]
            position += 1
            for i in range(8):
                priors[ids[step, 8 * j + i]] = signed((word >> (8 * i)) & 0xFF, 8)
    if np.any(priors == -128):
        errors.append(ERR_PRIOR)

    # Observables
    obs_masks = np.zeros(build.vars, dtype=np.uint64)
    commit = np.zeros(build.vars, dtype=bool)
    for step in range(build.steps):
        for k in range(64):
            obs_masks[ids[step, k]] = np.uint64(words[position])
            position += 1
        flags = words[position]
        position += 1
        for k in range(64):
            commit[ids[step, k]] = bool((flags >> k) & 1)

    # Trailer: only the first error in image order is reported
    if not errors and crc32_words(words[:position]) != words[position] & 0xFFFFFFFF:
        errors.append(ERR_CRC)
    if errors:
        return LoadResult(None, errors)

    iteration = _section_rows(build, descriptors, segments, 0, l_it)
    fold = _section_rows(build, descriptors, segments, l_it, l_it + l_cm)
    context = Context(build, r_d, w, c, l_it, l_cm, words, descriptors, priors, obs_masks, commit,
                      iteration, fold)
    return LoadResult(context, [])


# ============================================================================
# Active and shadow contexts
# ============================================================================


class ContextPair:
    """Active and shadow contexts as loads and swaps leave them, with no job running.

    A load invalidates the shadow when it starts, and only a load that
    passes makes it valid again, so nothing of a failed image can become
    active. A swap with an invalid shadow is rejected.
    """

    def __init__(self):
        self.active = None
        self.shadow = None

    def load(self, result):
        """Apply a load result; returns the ERR_STATUS bits it raises."""
        self.shadow = result.context
        return list(result.errors)

    def swap(self):
        """True when the swap is honored, False when it is rejected (SWAP_REJECTED)."""
        if self.shadow is None:
            return False
        self.active, self.shadow = self.shadow, None
        return True

    @property
    def status(self):
        return ((STATUS_ACTIVE_VALID if self.active is not None else 0)
                | (STATUS_SHADOW_VALID if self.shadow is not None else 0))


# ============================================================================
# Arithmetic of the fixed-point datapath
# ============================================================================


class FixedArithmetic:
    magnitude_start = MSG_MAX
    dtype = np.int64

    def __init__(self, settings):
        self.norm_a = settings.norm_a
        self.norm_b = settings.norm_b

    def message_input(self, posterior, message):
        return sat(posterior - message, MSG_MAX)

    def normalize(self, minimum):
        scaled = rnd_shift(self.norm_a * minimum, 4) - self.norm_b
        return np.minimum(MSG_MAX, np.maximum(0, scaled))

    def empty_minimum(self, minimum):
        return minimum

    def add_posterior(self, posterior, delta):
        return sat(posterior + delta, POST_MAX)

    def mix(self, prior, memory, strength):
        return sat(prior + rnd_shift(strength * (memory - prior), 7), POST_MAX)

    def start(self, prior):
        return prior.astype(np.int64)


# ============================================================================
# Schedules
# ============================================================================


def row_parity(rows, syndrome, decision):
    """Parity of every row over a decision (b, VARS) with its syndrome bit (b, rows)."""
    bits = decision[:, rows.edges] & rows.mask
    return (syndrome.astype(np.int64) + bits.sum(axis=2)) & 1


def check_node(rows, syndrome, q, arithmetic, counters=None):
    """Section 4.1 for every row at once; q has shape (b, rows, width)."""
    negative = (q < 0) & rows.mask
    magnitude = np.where(rows.mask, np.abs(q), arithmetic.magnitude_start)
    parity = (syndrome.astype(np.int64) + negative.sum(axis=2)) & 1
    first = np.argmin(magnitude, axis=2)
    min1 = np.take_along_axis(magnitude, first[..., None], axis=2)[..., 0]
    others = magnitude.copy()
    np.put_along_axis(others, first[..., None], arithmetic.magnitude_start, axis=2)
    min2 = arithmetic.empty_minimum(others.min(axis=2))
    if counters is not None:
        real = rows.weight[None, :] >= 2
        counters["equal_minima"] = counters.get("equal_minima", 0) + int(np.sum((min1 == min2) & real))
    norm1 = arithmetic.normalize(min1)
    norm2 = arithmetic.normalize(min2)
    is_first = np.arange(rows.edges.shape[1])[None, None, :] == first[..., None]
    out_magnitude = np.where(is_first, norm2[..., None], norm1[..., None])
    out_negative = (parity[..., None] ^ negative.astype(np.int64)).astype(bool)
    message = np.where(out_negative, -out_magnitude, out_magnitude)
    return np.where(rows.mask, message, 0)


def flooding_update(rows, syndrome, posterior, message, arithmetic, counters=None):
    """One flooding update of section 4.2 without the convergence skip: (parity, posterior, messages)."""
    read = posterior[:, rows.edges]
    parity = row_parity(rows, syndrome, posterior < 0)
    q = arithmetic.message_input(read, message)
    new_message = check_node(rows, syndrome, q, arithmetic, counters)
    delta = (new_message - message).reshape(posterior.shape[0], -1)
    accumulated = (rows.incidence @ delta.T).T
    updated = arithmetic.add_posterior(posterior, accumulated)
    if counters is not None:
        live = parity.any(axis=1)
        counters["q_saturated"] = counters.get("q_saturated", 0) + int(
            np.sum((np.abs(read - message) > MSG_MAX) & rows.mask & live[:, None, None]))
        counters["p_saturated"] = counters.get("p_saturated", 0) + int(
            np.sum((np.abs(posterior + accumulated) > POST_MAX) & live[:, None]))
    return parity, updated, new_message


def flooding_iteration(rows, syndrome, posterior, message, arithmetic, counters=None):
    """Section 4.2: (converged, decision, posterior after the iteration, new messages).

    A converged iteration skips its update, so its decision is the sign of P as read.
    """
    parity, updated, new_message = flooding_update(rows, syndrome, posterior, message, arithmetic, counters)
    converged = ~parity.any(axis=1)
    updated = np.where(converged[:, None], posterior, updated)
    return converged, posterior < 0, updated, new_message


def layered_iteration(rows, syndrome, posterior, message, arithmetic, counters=None):
    """Section 4.3: (converged, snapshots, posterior after every layer, new messages).

    Every row of a layer reads P as left by the earlier layers, and the layer's sums are added at its end.
    A converged iteration still makes every layer update.
    """
    batch = posterior.shape[0]
    snapshot = posterior < 0
    converged = ~row_parity(rows, syndrome, snapshot).any(axis=1)
    posterior = posterior.copy()
    new_message = message.copy()
    for layer, (first, end) in zip(rows.layer_sets(), rows.layers or [(0, rows.count)]):
        read = posterior[:, layer.edges]
        old = message[:, first:end]
        q = arithmetic.message_input(read, old)
        fresh = check_node(layer, syndrome[:, first:end], q, arithmetic, counters)
        delta = (fresh - old).reshape(batch, -1)
        total = (layer.incidence @ delta.T).T
        if counters is not None:
            counters["q_saturated"] = counters.get("q_saturated", 0) + int(
                np.sum((np.abs(read - old) > MSG_MAX) & layer.mask))
            counters["p_saturated"] = counters.get("p_saturated", 0) + int(
                np.sum(np.abs(posterior + total) > POST_MAX))
        posterior = arithmetic.add_posterior(posterior, total)
        new_message[:, first:end] = fresh
    return converged, snapshot, posterior, new_message


SCHEDULES = {
    ORDER_FLOODING: flooding_iteration,
    ORDER_LAYERED: layered_iteration,
}


# ============================================================================
# Legs and selection
# ============================================================================


def run_leg(rows, syndrome, posterior, cap, arithmetic, schedule, counters=None):
    """One leg on a batch; posterior is updated in place and ends as M of section 4.4."""
    batch = posterior.shape[0]
    message = np.zeros((batch,) + rows.edges.shape, dtype=arithmetic.dtype)
    iterations = np.zeros(batch, dtype=np.int64)
    converged = np.zeros(batch, dtype=bool)
    solution = np.zeros(posterior.shape, dtype=bool)
    live = np.arange(batch)
    for iteration in range(1, max(cap, 1) + 1):
        if live.size == 0:
            break
        done, decided, updated, new_message = schedule(rows, syndrome[live], posterior[live], message[live],
                                                       arithmetic, counters)
        iterations[live] = iteration
        converged[live] = done
        posterior[live] = updated
        message[live] = new_message
        solution[live[done]] = decided[done]
        live = live[~done]
    decision = np.where(converged[:, None], solution, posterior < 0)
    unsat = np.where(converged, 0, row_parity(rows, syndrome, decision).sum(axis=1))
    return decision, unsat, iterations, converged


def lfsr_draws(seed, window, draws):
    """u values of every lane for draws 0..draws-1, shape (draws, 64)."""
    lanes = np.arange(64, dtype=np.uint64)
    state = (np.uint64(seed & 0xFFFFFFFF) ^ np.uint64((window << 16) & 0xFFFFFFFF)
             ^ (lanes << np.uint64(8)) ^ np.uint64(0xA5)) & np.uint64(0xFFFFFFFF)
    state[state == 0] = 1
    taps = np.uint64(LFSR_TAPS)
    values = np.zeros((draws, 64), dtype=np.int64)
    for draw in range(draws):
        u = np.zeros(64, dtype=np.uint64)
        for step in range(8):
            out = state & np.uint64(1)
            state = (state >> np.uint64(1)) ^ (out * taps)
            u |= out << np.uint64(step)
        values[draw] = u.astype(np.int64)
    return values


def memory_strengths(build, settings, seed, window):
    """Strength of every physical variable for legs 1..LEGS-1, shape (LEGS-1, VARS)."""
    legs = settings.legs
    if legs <= 1:
        return np.zeros((0, build.vars), dtype=np.int64)
    u = lfsr_draws(seed, window, (legs - 1) * build.steps).reshape(legs - 1, build.steps, 64)
    if settings.g_max < settings.g_min:
        strength = np.full(u.shape, settings.g_min, dtype=np.int64)
    else:
        strength = settings.g_min + ((u * (settings.g_max - settings.g_min + 1)) >> 8)
    ids = sweep_position_ids(build)
    result = np.zeros((legs - 1, build.vars), dtype=np.int64)
    result[:, ids.reshape(-1)] = strength.reshape(legs - 1, -1)
    return result


@dataclass
class WindowResult:
    decision: np.ndarray
    unsat: np.ndarray
    weight: np.ndarray
    legs: np.ndarray
    iterations: np.ndarray
    solutions: np.ndarray
    osd: np.ndarray = None
    posterior: np.ndarray = None


def decode_window(rows, syndrome, prior, settings, strengths, arithmetic, counters=None):
    """Legs, selection and post-processor (sections 4.4 to 4.10) for a batch of windows.

    syndrome has shape (b, rows); strengths has shape (b, LEGS-1, VARS).
    """
    batch = syndrome.shape[0]
    schedule = SCHEDULES[settings.order]
    lam = arithmetic.start(prior)
    best_decision = np.zeros((batch, prior.size), dtype=bool)
    best_unsat = np.zeros(batch, dtype=np.int64)
    best_weight = np.zeros(batch, dtype=lam.dtype)
    legs = np.zeros(batch, dtype=np.int64)
    iterations = np.zeros(batch, dtype=np.int64)
    solutions = np.zeros(batch, dtype=np.int64)
    best_leg = np.zeros(batch, dtype=np.int64)
    memory = np.repeat(lam[None, :], batch, axis=0)
    running = np.ones(batch, dtype=bool)
    for leg in range(settings.legs):
        index = np.nonzero(running)[0]
        if index.size == 0:
            break
        if leg == 0:
            posterior = memory[index].copy()
        else:
            posterior = arithmetic.mix(lam[None, :], memory[index], strengths[index, leg - 1])
            if counters is not None:
                counters["mix_saturated"] = counters.get("mix_saturated", 0) + int(
                    np.sum(np.abs(posterior) >= POST_MAX))
        decision, unsat, its, _ = run_leg(rows, syndrome[index], posterior, settings.caps[leg],
                                          arithmetic, schedule, counters)
        weight = (decision * lam[None, :]).sum(axis=1)

        # Strict rank (unsat, weight), the first leg always wins
        if leg == 0:
            better = np.ones(index.size, dtype=bool)
        else:
            better = (unsat < best_unsat[index]) | ((unsat == best_unsat[index]) & (weight < best_weight[index]))
        chosen = index[better]
        best_decision[chosen] = decision[better]
        best_unsat[chosen] = unsat[better]
        best_weight[chosen] = weight[better]
        best_leg[chosen] = leg

        legs[index] += 1
        iterations[index] += its
        solutions[index] += unsat == 0
        memory[index] = posterior
        running[index] = (solutions[index] < settings.sol_target) & (leg + 1 < settings.legs)
    if counters is not None:
        failed = best_unsat > 0
        counters["failed_best_after_first"] = counters.get("failed_best_after_first", 0) + int(
            np.sum(failed & (best_leg > 0)))
        counters["failed_best_before_last"] = counters.get("failed_best_before_last", 0) + int(
            np.sum(failed & (best_leg < legs - 1)))

    # Post-processor on windows without a satisfying leg
    osd = np.zeros(batch, dtype=np.int64)
    if settings.osd_enable:
        for window in np.nonzero(solutions == 0)[0]:
            if best_unsat[window] > settings.osd_max_unsat:
                osd[window] = OSD_SKIPPED
                continue
            outcome = post_process(rows, syndrome[window], lam, memory[window], best_decision[window],
                                   best_unsat[window], best_weight[window], settings)
            osd[window] = outcome.code
            if outcome.code == OSD_SOLVED:
                best_decision[window] = outcome.decision
                best_unsat[window] = outcome.unsat
                best_weight[window] = outcome.weight
        if counters is not None:
            for code in range(OSD_SKIPPED, OSD_NOT_BETTER + 1):
                key = "osd_code_%d" % code
                counters[key] = counters.get(key, 0) + int(np.sum(osd == code))
    return WindowResult(best_decision, best_unsat, best_weight, legs, iterations, solutions, osd, memory)


# ============================================================================
# Post-processor
# ============================================================================


@dataclass
class LocalSystem:
    """Local columns and rows of one window (sections 4.8, 4.9).

    columns holds the variable of every local column in rank order. Row i
    is the bit mask rows[i] over the columns with right-hand side rhs[i],
    taken in table order, and origin[i] is its iteration row.
    """
    columns: np.ndarray
    rows: list
    rhs: list
    origin: list
    marked: int
    radius_one: int


@dataclass
class Reduction:
    """Row echelon basis of a local system: basis[j] = (row, rhs) for pivot column j."""
    width: int
    basis: dict
    consistent: bool

    @property
    def pivots(self):
        return sorted(self.basis)

    @property
    def free(self):
        return [j for j in range(self.width) if j not in self.basis]


@dataclass
class OsdOutcome:
    code: int
    system: LocalSystem = None
    reduction: Reduction = None
    candidates: list = None
    metrics: list = None
    chosen: int = None
    decision: np.ndarray = None
    unsat: int = None
    weight: object = None


def local_system(rows, syndrome, decision, posterior, radius):
    """Marks, ranking and local rows of one window (sections 4.7 to 4.9).

    syndrome holds the bit of every iteration row, decision is e and
    posterior is P of the last leg, both over physical IDs.
    """
    variables = decision.size
    residual = row_parity(rows, syndrome[None, :], decision[None, :])[0].astype(bool)

    # Radius-1 and radius-2 marks
    near = np.zeros(variables, dtype=bool)
    near[rows.edges[residual][rows.mask[residual]]] = True
    marked = near.copy()
    if radius == 2:
        reached = np.any(near[rows.edges] & rows.mask, axis=1)
        marked[rows.edges[reached][rows.mask[reached]]] = True

    # Ranking by (class, k_v, sweep index)
    candidates = np.nonzero(marked)[0]
    cost = np.where(decision[candidates], -posterior[candidates], posterior[candidates])
    order = np.lexsort((sweep_index(variables)[candidates], cost, (~near[candidates]).astype(np.int64)))
    columns = candidates[order[:V_MAX]]

    # Local rows, and all-zero rows for rows of U without a local column
    column_of = np.full(variables, -1, dtype=np.int64)
    column_of[columns] = np.arange(columns.size)
    local = column_of[rows.edges]
    present = (local >= 0) & rows.mask
    bits = np.where(present, np.left_shift(np.uint64(1), np.maximum(local, 0).astype(np.uint64)), np.uint64(0))
    masks = np.bitwise_or.reduce(bits, axis=1)
    kept = np.nonzero(present.any(axis=1) | residual)[0]
    return LocalSystem(columns, [int(masks[r]) for r in kept], [int(residual[r]) for r in kept],
                       [int(r) for r in kept], int(candidates.size), int(np.sum(near)))


def reduce_rows(rows, rhs, width):
    """GF(2) elimination of rows as they arrive, each reduced by the basis row of its lowest set column."""
    basis = {}
    consistent = True
    for row, bit in zip(rows, rhs):
        while row:
            lead = (row & -row).bit_length() - 1
            if lead not in basis:
                basis[lead] = (row, bit)
                break
            row ^= basis[lead][0]
            bit ^= basis[lead][1]
        if not row and bit:
            consistent = False
    return Reduction(width, basis, consistent)


def back_substitute(reduction, free_bits):
    """The solution with the free columns set as in free_bits (a column mask), pivots solved top down."""
    solution = free_bits
    for pivot in sorted(reduction.basis, reverse=True):
        row, bit = reduction.basis[pivot]
        value = bit ^ (bin(row & solution & ~(1 << pivot)).count("1") & 1)
        solution = (solution & ~(1 << pivot)) | (value << pivot)
    return solution


def order_one_candidates(reduction, cs_order):
    """OSD-0 then the order-1 candidate of each of the first cs_order free columns, as column masks."""
    candidates = [back_substitute(reduction, 0)]
    for column in reduction.free[:cs_order]:
        candidates.append(back_substitute(reduction, 1 << column))
    return candidates


def candidate_metric(candidate, columns, decision, prior):
    """dw: the sum of -lambda over set bits of e and +lambda over clear bits, on the columns of d.

    Float LLRs are summed exactly, because priors of equal value are common
    and rounding would otherwise break ties between candidates of equal dw.
    """
    chosen = columns[[j for j in range(columns.size) if candidate >> j & 1]]
    terms = np.where(decision[chosen], -prior[chosen], prior[chosen])
    if np.issubdtype(terms.dtype, np.integer):
        return int(terms.sum())
    return math.fsum(terms.tolist())


def choose_candidate(metrics):
    """Index of the smallest dw; OSD-0 and then the lower t win a tie."""
    return min(range(len(metrics)), key=lambda index: (metrics[index], index))


def post_process(rows, syndrome, prior, posterior, decision, unsat, weight, settings):
    """Sections 4.8 to 4.10 on one window that the post-processor runs on.

    prior is lambda and posterior P of the last leg, in the arithmetic of
    the caller. The outcome holds e' when its code is OSD_SOLVED.
    """
    system = local_system(rows, syndrome, decision, posterior, settings.osd_radius)
    reduction = reduce_rows(system.rows, system.rhs, system.columns.size)
    if not reduction.consistent:
        return OsdOutcome(OSD_INCONSISTENT, system, reduction)

    # Smallest dw, OSD-0 first and then the lower t on a tie
    candidates = order_one_candidates(reduction, settings.osd_cs_order)
    metrics = [candidate_metric(candidate, system.columns, decision, prior) for candidate in candidates]
    chosen = choose_candidate(metrics)

    # e' against the best by (unsatisfied count, weight)
    corrected = decision.copy()
    flipped = system.columns[[j for j in range(system.columns.size) if candidates[chosen] >> j & 1]]
    corrected[flipped] ^= True
    new_unsat = int(row_parity(rows, syndrome[None, :], corrected[None, :])[0].sum())
    new_weight = prior[corrected].sum()
    better = new_unsat < unsat or (new_unsat == unsat and new_weight < weight)
    return OsdOutcome(OSD_SOLVED if better else OSD_NOT_BETTER, system, reduction, candidates, metrics, chosen,
                      corrected, new_unsat, new_weight)


# ============================================================================
# Records
# ============================================================================


@dataclass
class Record:
    job_id: int
    window: int
    last: bool = False
    error: bool = False
    code: int = 0
    converged: bool = False
    failed: bool = False
    dump: bool = False
    legs: int = 0
    iterations: int = 0
    flips: int = 0
    weight: int = 0
    unsat: int = 0
    solutions: int = 0
    osd: int = OSD_NOT_RUN
    solution: object = None
    syndrome: object = None
    fold: object = None

    def beats(self):
        beat0 = (self.job_id & 0xFFFF) | (self.window & 0xFFFF) << 16
        beat0 |= int(self.converged) << 32 | int(self.failed) << 33 | int(self.error) << 34
        beat0 |= int(self.last) << 35 | int(self.dump) << 36 | (self.osd & 0x7) << 37
        beat0 |= (self.legs & 0x1F) << 40 | (self.iterations & 0xFFF) << 48
        beat2 = (self.weight & 0xFFFFF) | (self.unsat & 0x7FF) << 32 | (self.solutions & 0x1F) << 43
        beat2 |= (self.code & 0xF) << 48
        words = [beat0, self.flips & 0xFFFFFFFFFFFFFFFF, beat2]
        if self.dump:
            bits = np.asarray(self.solution, dtype=np.uint64)
            for start in range(0, bits.size, 64):
                chunk = bits[start:start + 64]
                words.append(int(np.sum(chunk << np.arange(64, dtype=np.uint64))))
        return [(int(index == len(words) - 1), word) for index, word in enumerate(words)]


@dataclass
class JobOutcome:
    job: Job
    records: list
    rounds: list
    complete: bool
    error_code: int = 0

    def statistics(self, osd=False):
        """STAT register values of the job; STAT_OSD_RUN and STAT_OSD_SAT are included only when osd is set.

        The release RTL leaves the two post-processor counters unmapped, so
        cases written for it do not read them.
        """
        normal = [record for record in self.records if not record.error]
        values = {
            REG_STAT_JOB: self.job.job_id & 0xFFFF,
            REG_STAT_WINDOWS: len(self.records),
            REG_STAT_ITERS: sum(record.iterations for record in normal),
            REG_STAT_LEGS: sum(record.legs for record in normal),
            REG_STAT_SAT: sum(record.converged for record in normal),
            REG_STAT_FAIL: sum(record.failed for record in normal),
        }
        if osd:
            values[REG_STAT_OSD_RUN] = sum(record.osd in (OSD_INCONSISTENT, OSD_SOLVED, OSD_NOT_BETTER)
                                           for record in normal)
            values[REG_STAT_OSD_SAT] = sum(record.osd == OSD_SOLVED for record in normal)
        return values


# ============================================================================
# Window flow and jobs
# ============================================================================


class Model:
    def __init__(self, build):
        self.build = build
        self.counters = {}

    def window_syndrome(self, context, rounds, window, fold):
        bits = np.zeros(1024, dtype=np.uint8)
        for r in range(context.w):
            start = r * context.r_d
            bits[start:start + context.r_d] = rounds[window * context.c + r]
        return bits ^ fold

    def decode(self, context, settings, syndrome_bits, seed, window):
        rows = context.iteration
        syndrome = syndrome_bits[rows.check][None, :]
        strengths = memory_strengths(self.build, settings, seed, window)[None]
        arithmetic = FixedArithmetic(settings)
        return decode_window(rows, syndrome, context.priors, settings, strengths, arithmetic, self.counters)

    def commit(self, context, decision, last):
        """Fold vector and observable flips of a committed solution (section 6.1)."""
        fold = np.zeros(1024, dtype=np.uint8)
        if not last:
            rows = context.fold
            parity = row_parity(rows, np.zeros((1, rows.count), dtype=np.int64), decision[None])[0]
            for check, bit in zip(rows.check, parity):
                fold[check] ^= bit
            selected = decision & context.commit
        else:
            selected = decision
        flips = 0
        for mask in context.obs_masks[selected]:
            flips ^= int(mask)
        return fold, flips

    def run_job(self, job, beats, position):
        """Consume one job's beats from position; returns (outcome, next position)."""
        context = job.context
        settings = job.settings.latched()
        per_round = context.beats_per_round
        needed = (job.windows - 1) * context.c + context.w
        rounds = []
        error_round = None

        # Framing (section 2.2)
        while len(rounds) < needed and error_round is None:
            bits = np.zeros(per_round * 64, dtype=np.uint8)
            for beat in range(per_round):
                if position >= len(beats):
                    return JobOutcome(job, self._decode_rounds(job, settings, rounds, len(rounds)),
                                      rounds, False), position
                tuser, tlast, data = beats[position]
                first = not rounds and beat == 0
                if tuser and not first:
                    error_round = len(rounds)
                    break
                position += 1
                if (first and not tuser) or bool(tlast) != (beat == per_round - 1):
                    error_round = len(rounds)
                    break
                bits[beat * 64:(beat + 1) * 64] = (np.uint64(data) >> np.arange(64, dtype=np.uint64)) & np.uint64(1)
            if error_round is None:
                rounds.append(bits[:context.r_d])

        if error_round is None:
            records = self._decode_rounds(job, settings, rounds, needed)
            outcome = JobOutcome(job, records, rounds, True)
        else:
            complete = [w for w in range(job.windows) if w * context.c + context.w - 1 < error_round]
            records = self._decode_rounds(job, settings, rounds, needed, limit=len(complete))
            if not records or not records[-1].error:
                records.append(Record(job.job_id, len(complete), last=True, error=True, code=CODE_FRAMING))
            outcome = JobOutcome(job, records, rounds, True, records[-1].code)

        # Rest of a failed job is dropped up to the next job's first beat
        if outcome.records and outcome.records[-1].error:
            while position < len(beats) and not beats[position][0]:
                position += 1
        return outcome, position

    def _decode_rounds(self, job, settings, rounds, available, limit=None):
        context = job.context
        records = []
        fold = np.zeros(1024, dtype=np.uint8)
        count = job.windows if limit is None else limit
        for window in range(count):
            if window * context.c + context.w > len(rounds):
                break
            last = window == job.windows - 1
            if context.iteration.conflict:
                records.append(Record(job.job_id, window, last=True, error=True, code=CODE_CONFLICT))
                break
            syndrome = self.window_syndrome(context, rounds, window, fold)
            result = self.decode(context, settings, syndrome, job.seed, window)
            decision = result.decision[0]
            if not last and context.fold.count and context.fold.conflict:
                records.append(Record(job.job_id, window, last=True, error=True, code=CODE_CONFLICT))
                break
            fold, flips = self.commit(context, decision, last)
            converged = bool(result.unsat[0] == 0)
            records.append(Record(
                job.job_id, window, last=last, converged=converged, failed=not converged, dump=job.dump,
                legs=int(result.legs[0]), iterations=int(result.iterations[0]), flips=flips,
                weight=int(result.weight[0]), unsat=int(result.unsat[0]), solutions=int(result.solutions[0]),
                osd=int(result.osd[0]), solution=decision.astype(np.uint8), syndrome=syndrome, fold=fold))
        return records

    def run(self, jobs, beats):
        """Decode jobs in queue order from one beat sequence [(tuser, tlast, data)]."""
        outcomes = []
        position = 0
        for job in jobs:
            outcome, position = self.run_job(job, beats, position)
            outcomes.append(outcome)
            if not outcome.complete:
                break
        return outcomes


# ============================================================================
# Stream helpers
# ============================================================================


def round_beats(bits, r_d, first, junk=None):
    """Beats of one round; junk fills the ignored bits above R_d when given."""
    per_round = (r_d + 63) // 64
    padded = np.zeros(per_round * 64, dtype=np.uint64)
    padded[:r_d] = np.asarray(bits[:r_d], dtype=np.uint64)
    beats = []
    for beat in range(per_round):
        chunk = padded[beat * 64:(beat + 1) * 64]
        data = int(np.sum(chunk << np.arange(64, dtype=np.uint64)))
        if junk is not None and beat == per_round - 1 and r_d % 64:
            data |= int(junk) & ~((1 << (r_d % 64)) - 1) & 0xFFFFFFFFFFFFFFFF
        beats.append((int(first and beat == 0), int(beat == per_round - 1), data))
    return beats


def job_beats(rounds, r_d, junk_rng=None):
    beats = []
    for index, bits in enumerate(rounds):
        junk = None if junk_rng is None else int(junk_rng.integers(0, 1 << 63)) << 1 | int(junk_rng.integers(0, 2))
        beats += round_beats(bits, r_d, index == 0, junk)
    return beats
