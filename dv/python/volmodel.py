"""Python access to the C reference model."""

import ctypes
import os
import subprocess

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL_DIR = os.path.join(REPO, "dv", "model")
BUILD = os.environ.get("VOL_BUILD", os.path.join(REPO, "build", "model"))

MOD_NAMES = ["QPSK", "16QAM", "64QAM", "256QAM"]
MODE_EXACT, MODE_TRELLIS, MODE_LINEAR = 0, 1, 2

GRP_ADDR = 0x0010_0000
CH_ADDR = 0x0100_0000
Y_ADDR = 0x0200_0000
LA_ADDR = 0x0400_0000
LLR_ADDR = 0x0600_0000
STATUS_ADDR = 0x0800_0000

_lib = None


def load():
    """Build the shared library when needed and load it."""
    global _lib
    if _lib is not None:
        return _lib
    subprocess.run(["make", "-s", "-C", MODEL_DIR, "BUILD=" + BUILD, os.path.join(BUILD, "libvol_model.so")],
                   check=True)
    lib = ctypes.CDLL(os.path.join(BUILD, "libvol_model.so"))
    u32, u64, i32 = ctypes.c_uint32, ctypes.c_uint64, ctypes.c_int
    p_ll = ctypes.POINTER(ctypes.c_longlong)
    p_i = ctypes.POINTER(ctypes.c_int)
    p_d = ctypes.POINTER(ctypes.c_double)
    job_args = [u32] * 5 + [u64] * 6 + [u32] * 6
    lib.vol_model_job.argtypes = job_args
    lib.vol_model_job_float.argtypes = job_args
    lib.vol_mem_wr_block.argtypes = [u64, ctypes.c_char_p, u64]
    lib.vol_exp_rd_block.argtypes = [u64, ctypes.POINTER(ctypes.c_int16), u64]
    lib.vol_expf_rd_block.argtypes = [u64, p_d, u64]
    lib.vol_exp_rd.argtypes = [u64]
    lib.vol_map.argtypes = [i32, ctypes.c_uint, p_i, p_i]
    lib.vol_model_last_count.argtypes = [i32]
    lib.vol_dpi_gram.argtypes = [p_i, i32, i32, i32, i32, i32, p_ll, p_ll]
    lib.vol_dpi_chol.argtypes = [i32, i32, i32, i32, i32, i32, p_ll, p_ll, p_ll, p_ll, p_i, p_ll, p_i]
    lib.vol_dpi_grp_const.argtypes = [i32, i32, i32, i32, p_ll]
    lib.vol_float_re.argtypes = [i32, i32, i32, p_d, p_d, p_d, p_d, ctypes.c_double, i32, ctypes.c_char_p, i32, p_d]
    _lib = lib
    return lib


def ptr(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def bits_per_symbol(mod):
    return 2 * (mod + 1)


def levels(mod):
    return 2 << mod


def cq(mod):
    return 1.0 / np.sqrt(2.0 * (levels(mod) ** 2 - 1) / 3.0)


def model_map(mod):
    """Odd-integer amplitudes of every label from the model, as a complex array."""
    lib = load()
    a_i, a_q = ctypes.c_int(), ctypes.c_int()
    points = []
    for label in range(1 << bits_per_symbol(mod)):
        lib.vol_map(mod, label, ctypes.byref(a_i), ctypes.byref(a_q))
        points.append(complex(a_i.value, a_q.value))
    return np.array(points)


class Job:
    """A job in the memory image: descriptor, channel, group records and samples."""

    def __init__(self, nt, nr, mod, nsc, nsym, mode=MODE_EXACT, density=0, apriori=False, llr_scale=16, tag=1,
                 u=1, p=1, purge=False):
        self.nt, self.nr, self.mod, self.nsc, self.nsym = nt, nr, mod, nsc, nsym
        self.mode, self.density, self.apriori, self.llr_scale, self.tag = mode, density, apriori, llr_scale, tag
        self.u, self.p, self.purge = u, p, purge
        self.q = bits_per_symbol(mod)
        self.groups = (nsc + 47) // 48
        self.pivot_floor = 0
        self.n0_floor = 0x40000
        self.clip_level = 0x7FFF
        self.clip_shift = 1
        self.h = np.zeros((nsc >> density, nr, nt), dtype=np.complex128)
        self.y = np.zeros((nsym, nsc, nr), dtype=np.complex128)
        self.cov = np.zeros((self.groups, 4), dtype=np.int64)
        self.e_h = np.zeros(self.groups, dtype=np.int64)
        self.e_r = np.zeros(self.groups, dtype=np.int64)
        self.e_y = np.zeros((self.groups, 14), dtype=np.int64)
        self.la = np.zeros((nsym, nsc, nt * self.q), dtype=np.int8)

    def words(self):
        shape = (self.nt | (self.nr << 4) | (self.mod << 8) | (self.mode << 12) | (self.density << 16)
                 | (int(self.apriori) << 20) | (int(self.purge) << 21))
        trellis = self.u | (self.p << 8) if self.mode == MODE_TRELLIS else 0
        return [self.tag, shape, trellis, self.nsc | (self.nsym << 16), self.llr_scale,
                CH_ADDR, GRP_ADDR, Y_ADDR, LA_ADDR, LLR_ADDR, STATUS_ADDR,
                self.pivot_floor, self.n0_floor, 0x400, self.clip_level, self.clip_shift, 0]

    def store(self):
        lib = load()
        lib.vol_mem_clear()

        # Write the group records
        rec = np.zeros((self.groups, 64), dtype=np.uint8)
        rec[:, 0:8] = self.cov.astype("<u2").view(np.uint8).reshape(self.groups, 8)
        rec[:, 32] = self.e_h | (self.e_r << 4)
        for s in range(14):
            rec[:, 33 + s // 2] |= (self.e_y[:, s] << (4 * (s & 1))).astype(np.uint8)
        lib.vol_mem_wr_block(GRP_ADDR, rec.tobytes(), rec.size)

        # Write the channel entries
        entry = 32 if self.nr * self.nt <= 8 else 64
        words = np.zeros((self.h.shape[0], entry // 4, 2), dtype="<i2")
        hl = np.transpose(self.h, (0, 2, 1)).reshape(self.h.shape[0], -1)
        words[:, :hl.shape[1], 0] = np.real(hl)
        words[:, :hl.shape[1], 1] = np.imag(hl)
        lib.vol_mem_wr_block(CH_ADDR, words.tobytes(), words.nbytes)

        # Write the samples and a priori LLRs
        ys = np.zeros(self.y.shape + (2,), dtype="<i2")
        ys[..., 0] = np.real(self.y)
        ys[..., 1] = np.imag(self.y)
        lib.vol_mem_wr_block(Y_ADDR, ys.tobytes(), ys.nbytes)
        if self.apriori:
            lib.vol_mem_wr_block(LA_ADDR, self.la.tobytes(), self.la.size)

    def run(self):
        """Run the fixed-point model, return (code, LLRs [sym, sc, NT*q] or None, counters)."""
        lib = load()
        self.store()
        lib.vol_exp_clear()
        code = lib.vol_model_job(*self.words())
        counts = [lib.vol_model_last_count(i) for i in range(7)]
        if code != 0:
            return code, None, counts
        n = self.nsym * self.nsc * self.nt * self.q
        out = np.zeros(n, dtype=np.int16)
        lib.vol_exp_rd_block(LLR_ADDR, ptr(out, ctypes.c_int16), n)
        llr = out.astype(np.int64)
        llr[llr >= 128] -= 256
        return code, llr.reshape(self.nsym, self.nsc, self.nt * self.q), counts

    def run_float(self):
        """Run the double path on the stored job, return (code, float LLRs)."""
        lib = load()
        self.store()
        lib.vol_expf_clear()
        code = lib.vol_model_job_float(*self.words())
        if code != 0:
            return code, None
        n = self.nsym * self.nsc * self.nt * self.q
        out = np.zeros(n, dtype=np.float64)
        lib.vol_expf_rd_block(LLR_ADDR, ptr(out, ctypes.c_double), n)
        return code, out.reshape(self.nsym, self.nsc, self.nt * self.q)


def fit_cov(n0_units):
    """Covariance diagonal value and exponent for a noise level in squared channel LSBs."""
    e_r = 0
    while n0_units / (1 << e_r) > 65535:
        e_r += 1
    return int(round(n0_units / (1 << e_r))), e_r


class Report:
    """Pass and fail counter of one check script."""

    def __init__(self, name):
        self.name, self.passed, self.failed = name, 0, 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
            print("  pass: " + what, flush=True)
        else:
            self.failed += 1
            print("  FAIL: " + what, flush=True)

    def finish(self):
        print("%s: %d passed, %d failed" % (self.name, self.passed, self.failed), flush=True)
        raise SystemExit(1 if self.failed else 0)
