# =============================================================================
# config.py : block configuration and build constants
# =============================================================================
"""Block configuration (the fields of ``pz_cfg_t`` that a block runs with),
line contexts (``eng_ctx_t``) and the link build's timing constants.

``BlockConfig(row_code=1, col_code=1, row_short=0, col_short=0)`` describes a
(64,57) product code. A code is named by m and its correcting power t, as the
index 4*(t - 1) + m - 5: 0 for (32,26) to 3 for (256,247), and 4 for (32,21)
to 7 for (256,239) (``code_index(m, t)``). ``patterns`` is 4, 8 or 16 and
``rule`` is ``RULE_COMPETITOR`` (0) or ``RULE_SIMPLIFIED`` (1), and
``comb_rule`` is ``COMB_SUM`` (0) or ``COMB_MEAN`` (1). ``n_max`` is the size
of the link top that runs the block, which sets its natural latency.
"""

from dataclasses import dataclass, field, replace

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------

LANES      = 32
R_MAX      = 15
W_MAX      = 31
RP_MAX     = 63
F_MAX      = 63
ALPHA_FRAC = 4
ALPHA_MAX  = 31
BETA_MAX   = 63
GAMMA_MAX  = 63
LRPS       = 4
PATTERNS   = 16

RULE_COMPETITOR = 0
RULE_SIMPLIFIED = 1

COMB_SUM  = 0
COMB_MEAN = 1

PATTERN_FIELD = {4: 0, 8: 1, 16: 2}

# -----------------------------------------------------------------------------
# Link build timing
# -----------------------------------------------------------------------------

LINK_N_MAX = 128
L_FMT      = 2
ENG_PIPE   = 28
P_MAX      = 1024
FIFO_DEPTH = 64
HALF_ITERATIONS = 8
LINK_ITER  = 4
LINK_NB    = 8
COMB_EXTRA = 6

# ID register, build in [31:16] and version 3 in [15:0]
ID_LINK = 0x00010004
ID_TERM = 0x00020004

# L_OUT of each size, the largest packing lead of its codes plus ten. The
# output stage is one unit in both builds, so the terminal build takes the
# value of its own N_MAX from the same table.
OUT_LATENCY = {
    32:  41,
    64:  96,
    128: 194,
    256: 400,
}
LINK_OUT_LATENCY = {n_max: OUT_LATENCY[n_max] for n_max in (32, 64, 128)}


@dataclass(frozen=True)
class LinkBuild:
    """Sizes and latency constants of a link top built at ``n_max``."""

    n_max: int = LINK_N_MAX

    def __post_init__(self):
        if LINK_OUT_LATENCY.get(self.n_max) is None:
            raise ValueError(f"no link build size is given for N_MAX = {self.n_max}")

    @property
    def b_max(self):
        return self.n_max // LANES

    @property
    def t_max(self):
        return LANES * self.b_max * self.b_max

    @property
    def l_eng(self):
        return self.b_max + ENG_PIPE

    @property
    def l_tp(self):
        return self.t_max + 8

    @property
    def l_comb(self):
        return self.b_max + COMB_EXTRA

    @property
    def l_out(self):
        return LINK_OUT_LATENCY[self.n_max]

    @property
    def l_link(self):
        return (L_FMT + self.l_comb + HALF_ITERATIONS * (self.l_eng + self.l_tp)
                + self.l_out)

    def engine_start(self, stage):
        """Cycles from t0 to the first input beat of engine E``stage``, s_k - t0."""
        return L_FMT + self.l_comb + (stage - 1) * (self.l_eng + self.l_tp)

    @property
    def last_stage_start(self):
        """Cycles from t0 to E8's first output beat, where a kept block takes
        its buffer."""
        return self.engine_start(HALF_ITERATIONS) + self.l_eng

    @property
    def p_max(self):
        return P_MAX

    @property
    def codes(self):
        """Code indices of either t up to N_MAX, the codes a commit accepts."""
        return held_codes(self.n_max)

    @property
    def codes_t1(self):
        """Single-error-correcting code indices up to N_MAX."""
        return tuple(code for code in CODES_T1 if code_n(code) <= self.n_max)

    @property
    def codes_t2(self):
        """Double-error-correcting code indices up to N_MAX."""
        return tuple(code for code in CODES_T2 if code_n(code) <= self.n_max)


LINK   = LinkBuild()
B_MAX  = LINK.b_max
T_MAX  = LINK.t_max
L_ENG  = LINK.l_eng
L_COMB = LINK.l_comb
L_TP   = LINK.l_tp
L_OUT  = LINK.l_out
L_LINK = LINK.l_link

# -----------------------------------------------------------------------------
# Half-iteration parameters
# -----------------------------------------------------------------------------

# (alpha, beta, gamma) of HI0 to HI7, the register reset values of the
# Penzance-TPC interface, section 4.2
HI_RESET = (
    (0,  10, 30),
    (4,  15, 30),
    (8,  18, 30),
    (8,  18, 30),
    (8,  18, 30),
    (8,  18, 30),
    (8,  18, 30),
    (8,  18, 30),
)

# Values at which the model meets its accuracy target, with QUANT_SCALE in
# the channel
HI_TUNED = HI_RESET


CODES_T1 = (0, 1, 2, 3)
CODES_T2 = (4, 5, 6, 7)
CODES    = CODES_T1 + CODES_T2


def code_index(m, t):
    return 4 * (t - 1) + m - 5


def held_codes(n_max):
    """Codes of either t that a top of ``n_max`` holds, t = 1 first."""
    return tuple(code for code in CODES if code_n(code) <= n_max)


def code_n(code):
    return 32 << (code & 3)


def code_m(code):
    return 5 + (code & 3)


def code_t(code):
    return 1 + (code >> 2)


def code_k(code):
    return code_n(code) - code_t(code) * code_m(code) - 1


def beats(code, short):
    """Beats per line, ceil((n - s)/32)."""
    return -(-(code_n(code) - short) // LANES)


@dataclass(frozen=True)
class BlockConfig:
    row_code:    int = 0
    col_code:    int = 0
    row_short:   int = 0
    col_short:   int = 0
    patterns:    int = 16
    rule:        int = RULE_COMPETITOR
    hi:          tuple = field(default=HI_RESET)
    cfg_index:   int = 0
    const_delay: bool = False
    total:       int = None
    n_max:       int = LINK_N_MAX
    comb_rule:   int = COMB_SUM

    def __post_init__(self):
        if self.total is None:
            object.__setattr__(self, "total", self.natural)
        for code, short in ((self.row_code, self.row_short), (self.col_code, self.col_short)):
            if code not in CODES:
                raise ValueError(f"code {code} is not 0 to 7")
            if not 0 <= short <= code_k(code) - 1:
                raise ValueError(f"shortening {short} outside 0 to k-1 for code {code}")
        if self.patterns not in PATTERN_FIELD:
            raise ValueError(f"patterns must be 4, 8 or 16, not {self.patterns}")
        if self.rule not in (RULE_COMPETITOR, RULE_SIMPLIFIED):
            raise ValueError(f"rule must be 0 or 1, not {self.rule}")
        if self.comb_rule not in (COMB_SUM, COMB_MEAN):
            raise ValueError(f"combining rule must be 0 or 1, not {self.comb_rule}")
        if len(self.hi) < HALF_ITERATIONS:
            raise ValueError("eight half-iteration parameter sets are needed")
        for alpha, beta, gamma in self.hi:
            if not (0 <= alpha <= ALPHA_MAX and 0 <= beta <= BETA_MAX and 0 <= gamma <= GAMMA_MAX):
                raise ValueError(f"half-iteration parameters out of range: {(alpha, beta, gamma)}")

    # Shape
    @property
    def n1(self):
        return code_n(self.col_code)

    @property
    def n2(self):
        return code_n(self.row_code)

    @property
    def k1(self):
        return code_k(self.col_code)

    @property
    def k2(self):
        return code_k(self.row_code)

    @property
    def s1(self):
        return self.col_short

    @property
    def s2(self):
        return self.row_short

    @property
    def br(self):
        return beats(self.row_code, self.row_short)

    @property
    def bc(self):
        return beats(self.col_code, self.col_short)

    @property
    def block_time(self):
        return LANES * self.br * self.bc

    @property
    def info_bits(self):
        return (self.k1 - self.s1) * (self.k2 - self.s2)

    @property
    def frame_beats(self):
        return -(-self.info_bits // LANES)

    @property
    def rate(self):
        """Code rate over the transmitted positions."""
        return self.info_bits / ((self.n1 - self.s1) * (self.n2 - self.s2))

    # Latency
    @property
    def natural(self):
        return LinkBuild(self.n_max).l_link

    @property
    def latency(self):
        return self.total if self.const_delay else self.natural

    def with_(self, **changes):
        return replace(self, **changes)


@dataclass(frozen=True)
class LineContext:
    """Context of one line at an engine input (``eng_ctx_t``)."""

    code:     int
    short:    int
    beats:    int
    void:     bool = False
    patterns: int = 16
    rule:     int = RULE_COMPETITOR
    alpha:    int = 0
    beta:     int = 0
    gamma:    int = 0
    seq:      int = 0
    bypass:   bool = False

    def __post_init__(self):
        if self.code not in CODES:
            raise ValueError(f"code {self.code} is not 0 to 7")
        if not 0 <= self.short <= code_k(self.code) - 1:
            raise ValueError(f"shortening {self.short} outside 0 to k-1")
        if self.beats != beats(self.code, self.short):
            raise ValueError(f"B = {self.beats} does not match code {self.code} shortened by {self.short}")
        if self.patterns not in PATTERN_FIELD:
            raise ValueError(f"patterns must be 4, 8 or 16, not {self.patterns}")
        if self.rule not in (RULE_COMPETITOR, RULE_SIMPLIFIED):
            raise ValueError(f"rule must be 0 or 1, not {self.rule}")
        if not (0 <= self.alpha <= ALPHA_MAX and 0 <= self.beta <= BETA_MAX
                and 0 <= self.gamma <= GAMMA_MAX):
            raise ValueError("alpha, beta or gamma out of range")

    @property
    def n(self):
        return code_n(self.code)

    @property
    def width(self):
        """Grid positions of the line, 32*B."""
        return LANES * self.beats

    @property
    def offset(self):
        """Code position of grid position 0."""
        return self.n - self.width

    def decode_key(self):
        """Fields that change the decode, seq excluded."""
        return (self.code, self.short, self.beats, self.void, self.patterns, self.rule,
                self.alpha, self.beta, self.gamma, self.bypass)
