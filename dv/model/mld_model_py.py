"""ctypes binding of the reference model"""
import ctypes
import os
import zlib

import numpy as np

CFG_WORDS = 16
VRD_WORDS = 16
ST_WORDS = 16
JOB_WORDS = 8

FMT_INT8, FMT_E4M3, FMT_E5M2, FMT_BF16 = 0, 1, 2, 3
OFMT_INT8, OFMT_E4M3, OFMT_E5M2, OFMT_BF16, OFMT_INT32, OFMT_FP32 = 0, 1, 2, 3, 4, 5
VC_PASS, VC_DATAEXC, VC_LOCATED, VC_UNLOC = 0, 1, 2, 3
VC_NAMES = ["pass", "data exception", "located", "unlocated"]
NRULE_BASE, NRULE_SUBNORMAL = 0, 1
RK_DATA, RK_DIG0, RK_DIG1, RK_DIG2, RK_MAG, RK_WCHK, RK_WABS = range(7)

(CFG_ROWS, CFG_DCOLS, CFG_FMTA, CFG_FMTB, CFG_MT, CFG_K, CFG_W, CFG_CHKEN, CFG_FMAP_LO, CFG_FMAP_HI,
 CFG_WIT_LO, CFG_WIT_HI, CFG_ATT, CFG_NRULE) = range(14)
(VRD_CLASS, VRD_ROLE_FAIL_LO, VRD_ROLE_FAIL_HI, VRD_OBS_FAIL_LO, VRD_OBS_FAIL_HI, VRD_OBS_EVAL_LO,
 VRD_OBS_EVAL_HI, VRD_FIRST_ROW, VRD_EXC_COUNT, VRD_KAPPA, VRD_NTERM, VRD_ROW_FAIL, VRD_NONFINITE,
 VRD_MIR_FAIL) = range(14)
(JOB_ROWS, JOB_DCOLS, JOB_SPM_KIB, JOB_MT, JOB_RING_INDEX, JOB_FMAP_LO, JOB_FMAP_HI, JOB_NRULE) = range(8)

HOOK = ctypes.CFUNCTYPE(None, ctypes.c_void_p, ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int,
                        ctypes.c_int, ctypes.POINTER(ctypes.c_uint), ctypes.POINTER(ctypes.c_ulonglong),
                        ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_uint))


def ptr(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        lib = self.lib
        lib.mld_model_decode.restype = ctypes.c_float
        lib.mld_model_decode.argtypes = [ctypes.c_int, ctypes.c_uint]
        lib.mld_model_encode.restype = ctypes.c_uint
        lib.mld_model_encode.argtypes = [ctypes.c_int, ctypes.c_float]
        lib.mld_model_unpack.restype = ctypes.c_uint
        lib.mld_model_unpack.argtypes = [ctypes.c_int, ctypes.c_uint]
        lib.mld_model_op_value.restype = ctypes.c_float
        lib.mld_model_op_value.argtypes = [ctypes.c_uint]
        lib.mld_model_widen.restype = ctypes.c_ulonglong
        lib.mld_model_widen.argtypes = [ctypes.c_uint]
        lib.mld_model_fma_bits.restype = ctypes.c_uint
        lib.mld_model_fma_bits.argtypes = [ctypes.c_uint] * 3
        lib.mld_model_add_up.restype = ctypes.c_float
        lib.mld_model_add_up.argtypes = [ctypes.c_float, ctypes.c_float]
        lib.mld_model_round_up8.restype = ctypes.c_float
        lib.mld_model_round_up8.argtypes = [ctypes.c_float]
        lib.mld_model_digits.argtypes = [ctypes.c_float, ctypes.POINTER(ctypes.c_float)]
        lib.mld_model_threshold_rows.argtypes = [ctypes.c_int] * 4 + [ctypes.POINTER(ctypes.c_uint)] * 2
        lib.mld_model_fp_check.restype = ctypes.c_int
        lib.mld_model_fp_check.argtypes = [ctypes.c_float] * 3 + [ctypes.c_uint] * 2 + [ctypes.c_int]
        lib.mld_model_crc32.restype = ctypes.c_uint
        lib.mld_model_crc32.argtypes = [ctypes.c_char_p, ctypes.c_ulonglong]
        lib.mld_model_validate.restype = ctypes.c_int
        lib.mld_model_validate.argtypes = [ctypes.c_char_p, ctypes.c_int, ctypes.c_int]
        lib.mld_model_tile.restype = ctypes.c_int
        lib.mld_model_map.restype = ctypes.c_int
        lib.mld_model_map.argtypes = [ctypes.c_int, ctypes.c_ulonglong, ctypes.c_ulonglong] + \
            [ctypes.POINTER(ctypes.c_int)] * 3
        lib.mld_model_set_stuck.argtypes = [ctypes.c_int] * 4
        lib.mld_model_set_hook.argtypes = [HOOK, ctypes.c_void_p, ctypes.c_int]
        lib.mld_model_job.restype = ctypes.c_int
        lib.mld_model_job.argtypes = [ctypes.c_char_p, ctypes.c_ulonglong, ctypes.POINTER(ctypes.c_ubyte),
                                      ctypes.c_ulonglong, ctypes.c_ulonglong, ctypes.POINTER(ctypes.c_int),
                                      ctypes.POINTER(ctypes.c_uint)]

    def threshold(self, k_len, m_rows, rows=32, rule=NRULE_BASE):
        kappa, nterm = ctypes.c_uint(), ctypes.c_uint()
        self.lib.mld_model_threshold_rows(k_len, m_rows, rows, rule, ctypes.byref(kappa), ctypes.byref(nterm))
        return kappa.value, nterm.value

    def tile(self, a_codes, b_codes, fmt_a, fmt_b, rows=32, dcols=32, fmap=0, wit=0, attempt=0,
             rule=NRULE_SUBNORMAL, check=True):
        """Run one tile; returns (class, C bits, finished rows, cse words, verdict)"""
        a_codes = np.ascontiguousarray(a_codes, dtype=np.uint16)
        b_codes = np.ascontiguousarray(b_codes, dtype=np.uint16)
        m_rows, k_len = a_codes.shape
        width = b_codes.shape[1]
        pcols = dcols + 3
        cfg = np.zeros(CFG_WORDS, dtype=np.int32)
        cfg[CFG_ROWS], cfg[CFG_DCOLS], cfg[CFG_FMTA], cfg[CFG_FMTB] = rows, dcols, fmt_a, fmt_b
        cfg[CFG_MT], cfg[CFG_K], cfg[CFG_W], cfg[CFG_CHKEN] = m_rows, k_len, width, int(check)
        cfg[CFG_FMAP_LO], cfg[CFG_FMAP_HI] = np.uint32(fmap & 0xFFFFFFFF).view(np.int32), fmap >> 32
        cfg[CFG_WIT_LO], cfg[CFG_WIT_HI] = np.uint32(wit & 0xFFFFFFFF).view(np.int32), wit >> 32
        cfg[CFG_ATT], cfg[CFG_NRULE] = attempt, rule
        c = np.zeros((m_rows, width), dtype=np.uint32)
        fin = np.zeros((m_rows + 6, pcols), dtype=np.uint32)
        cse = np.zeros(2 * (dcols + 2) + 1, dtype=np.uint32)
        vrd = np.zeros(VRD_WORDS, dtype=np.uint32)
        cls = self.lib.mld_model_tile(ptr(cfg, ctypes.c_int), ptr(a_codes, ctypes.c_ushort),
                                      ptr(b_codes, ctypes.c_ushort), ptr(c, ctypes.c_uint),
                                      ptr(fin, ctypes.c_uint), ptr(cse, ctypes.c_uint), ptr(vrd, ctypes.c_uint))
        if cls < 0:
            raise ValueError("tile rejected: %d" % cls)
        return cls, c, fin, cse, vrd

    def job(self, desc, desc_addr, image, base, rows=32, dcols=32, spm_kib=512, m_tile=0, ring=0, fmap=0,
            rule=NRULE_SUBNORMAL):
        opt = np.zeros(JOB_WORDS, dtype=np.int32)
        opt[JOB_ROWS], opt[JOB_DCOLS], opt[JOB_SPM_KIB], opt[JOB_MT] = rows, dcols, spm_kib, m_tile
        opt[JOB_RING_INDEX], opt[JOB_FMAP_LO], opt[JOB_FMAP_HI], opt[JOB_NRULE] = ring, fmap & 0xFFFFFFFF, fmap >> 32, rule
        st = np.zeros(ST_WORDS, dtype=np.uint32)
        code = self.lib.mld_model_job(bytes(desc), desc_addr, ptr(image, ctypes.c_ubyte), base, image.size,
                                      ptr(opt, ctypes.c_int), ptr(st, ctypes.c_uint))
        return code, st


def to_codes(values, fmt):
    """Storage codes of float values in a format (values must be representable)"""
    import ml_dtypes
    dtype = {FMT_E4M3: ml_dtypes.float8_e4m3fn, FMT_E5M2: ml_dtypes.float8_e5m2, FMT_BF16: ml_dtypes.bfloat16}[fmt]
    raw = np.asarray(values, dtype=np.float32).astype(dtype)
    view = np.uint16 if fmt == FMT_BF16 else np.uint8
    return raw.view(view).astype(np.uint16), raw.astype(np.float32)


def descriptor(fields):
    """128-byte descriptor from a dict of word index to value, with its CRC-32"""
    words = [0] * 32
    for index, value in fields.items():
        words[index] = value & 0xFFFFFFFF
    data = b"".join(w.to_bytes(4, "little") for w in words[:31])
    crc = zlib.crc32(data) & 0xFFFFFFFF
    return data + crc.to_bytes(4, "little")
