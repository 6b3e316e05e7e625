# ============================================================================
# cases_errors.py : error, reset, context and regression case families
# ============================================================================

from dv.model import regress

FAMILIES = dict(regress.FAMILIES)
