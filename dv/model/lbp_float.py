# ============================================================================
# lbp_float.py : float64 reference of the decoding schedule
# ============================================================================

import numpy as np

from dv.model.lbp_model import MSG_MAX, decode_window

# Weight-1 rows have no other edge, so they send the normalized start value
# of the fixed datapath (127 LSBs) instead of infinity.
EMPTY_MINIMUM = MSG_MAX * 0.25


class FloatArithmetic:
    """Same schedules, legs, caps and strengths as the fixed datapath, in LLR units, unsaturated.

    decode_window runs the flooding or the layered schedule of lbp_model with these operations, so both
    orders read the same layers and make the same convergence decisions as the fixed model. Its
    post-processor marks, ranks and reduces as in the fixed model, with flip costs taken from the float
    posterior and dw and candidate weights from the float LLRs. dw is summed exactly, so candidates of equal
    real dw tie and the tie-breaks of the fixed model apply.
    """
    magnitude_start = np.inf
    dtype = np.float64

    def __init__(self, settings):
        self.scale = settings.norm_a / 16.0
        self.offset = settings.norm_b / 4.0

    def message_input(self, posterior, message):
        return posterior - message

    def normalize(self, minimum):
        return np.maximum(0.0, self.scale * minimum - self.offset)

    def empty_minimum(self, minimum):
        return np.where(np.isinf(minimum), EMPTY_MINIMUM, minimum)

    def add_posterior(self, posterior, delta):
        return posterior + delta

    def mix(self, prior, memory, strength):
        return prior + strength / 128.0 * (memory - prior)

    def start(self, prior):
        return np.asarray(prior, dtype=np.float64)


def decode_float(rows, syndrome, llr, settings, strengths, counters=None):
    """Float decode of a batch of windows in the order of settings; llr holds the prior of every physical ID."""
    return decode_window(rows, syndrome, llr, settings, strengths, FloatArithmetic(settings), counters)
