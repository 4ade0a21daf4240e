# =============================================================================
# ak_job.py : one unit job on a bank image through the model library
# =============================================================================

import ctypes
import pathlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIBRARY = ROOT / "build" / "model" / "libak_model.so"

UNITS = {"cmac0": 0, "cmac1": 1, "calu": 2, "vit": 3, "bit": 4, "dma": 5}
STATUS = {0: "done", 1: "aborted", 2: "bounds", 3: "saturated", 4: "refused"}
BANKS = 16
BANK_WORDS = 1024

_lib = None


def library():
    global _lib
    if _lib is None:
        if not LIBRARY.exists():
            raise FileNotFoundError(f"{LIBRARY} missing, run dv/model/build.sh")
        _lib = ctypes.CDLL(str(LIBRARY))
        _lib.ak_model_job_image.restype = ctypes.c_int
    return _lib


def desc(bank, base=0, count=1024, step=0, lo=0, hi=1023, mode=0, direction=0):
    """Descriptor words 0 and 1 as setdesc takes them (interface 6.3)."""
    word0 = (base & 0x3FF) | (step & 0x7FF) << 10 | (count & 0x7FF) << 21
    word1 = (lo & 0x3FF) | (hi & 0x3FF) << 10 | (bank & 0xF) << 20 | (mode & 7) << 24 | (direction & 1) << 27
    return word0, word1


def _arguments(descs, params):
    if len(descs) > 4 or len(params) > 4:
        raise ValueError("at most four descriptors and four parameter words")
    mask = 0
    words = [0] * 8
    for index, d in enumerate(descs):
        if d is None:
            continue
        mask |= 1 << index
        words[2 * index], words[2 * index + 1] = d
    param = list(params) + [0] * (4 - len(params))
    return mask, (ctypes.c_uint32 * 8)(*words), (ctypes.c_uint32 * 4)(*[p & 0xFFFFFFFF for p in param])


def _image(banks):
    image = np.ascontiguousarray(np.array(banks, dtype=np.uint32).reshape(BANKS, BANK_WORDS)).copy()
    return image, image.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32))


def run(unit, op, descs, params, banks):
    """Runs one job; returns (bank image after the job, status, [result0, result1]).

    unit is a number or a name of UNITS, descs a list of up to four
    descriptors from desc() (None for a slot the job does not name), params
    up to four parameter words and banks a 16 x 1,024 array of words.
    """
    unit = UNITS.get(unit, unit)
    mask, words, param = _arguments(descs, params)
    image, pointer = _image(banks)
    result = (ctypes.c_uint32 * 2)()
    status = library().ak_model_job_image(unit, op, mask, words, param, pointer, result)
    if status < 0:
        raise NotImplementedError(f"unit {unit} has no model")
    return image, status, [result[0], result[1]]


def run_dma(op, descs, params, banks, memory, memory_base=0):
    """Runs one DMA descriptor; returns (bank image, system memory, status, results).

    memory is a bytes-like image of system memory starting at byte address
    memory_base.
    """
    mask, words, param = _arguments(descs, params)
    image, pointer = _image(banks)
    system = np.frombuffer(bytes(memory), dtype=np.uint8).copy()
    result = (ctypes.c_uint32 * 2)()
    status = library().ak_model_dma_image(op, mask, words, param, pointer,
                                          system.ctypes.data_as(ctypes.POINTER(ctypes.c_uint8)),
                                          ctypes.c_uint32(memory_base), ctypes.c_uint32(len(system)), result)
    if status < 0:
        raise NotImplementedError("DMA has no model")
    return image, system, status, [result[0], result[1]]
