"""ctypes access to the C reference model (built by dv/model/Makefile)."""

import ctypes
import os
import subprocess
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("TND_MODEL_BUILD", ROOT / "build/vunit/model"))


def load():
    subprocess.run(["make", "-s", "-C", str(ROOT / "dv/model"), f"BUILD={BUILD}"], check=True)
    return ctypes.CDLL(str(BUILD / "libtndmodel.so"))


def tpc_decode(lib, llr, max_iter, early_stop, alpha, beta):
    n = llr.shape[0]
    llr = np.ascontiguousarray(llr, dtype=np.int8)
    hd = np.zeros((n, n), np.uint8)
    ints = ctypes.c_int * 8
    iterations = lib.tnd_tpc_decode_flat(int(n == 64), max_iter, int(early_stop), ints(*alpha), ints(*beta),
                                         llr.ctypes.data_as(ctypes.c_void_p), hd.ctypes.data_as(ctypes.c_void_p))
    return hd, iterations
