#!/usr/bin/env python3
# Reference model cross-check against galois and reedsolo
import ctypes
import multiprocessing
import os
import random
import subprocess
import sys

import galois
import reedsolo

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MODEL = os.path.join(ROOT, "dv", "model")
BUILD = os.path.join(ROOT, "build", "model")
SOURCES = ["sam_gf.c", "sam_codec.c", "sam_channel.c", "sam_decoder.c", "sam_dtd.c", "sam_accum.c"]

ROWS = 256
COLS = 175
DATA_ROWS = 224
DATA_COLS = 173
USER_BYTES = DATA_ROWS * DATA_COLS

passed = 0
failed = 0
MODEL_LIBRARY = None


def check(condition, name):
    global passed, failed
    if condition:
        passed += 1
        print(f"model-check: pass  {name}")
    else:
        failed += 1
        print(f"model-check: FAIL  {name}")


def build():
    os.makedirs(BUILD, exist_ok=True)
    sources = [os.path.join(MODEL, name) for name in SOURCES]
    library = os.path.join(BUILD, "libsam_model.so")
    selftest = os.path.join(BUILD, "model_selftest")
    flags = ["-Wall", "-Wextra", "-O2"]

    # shared library for ctypes, then the self-test as C11 and the sources as C++17, compiled side by side
    steps = [
        ["gcc", "-std=c11", *flags, "-shared", "-fPIC", "-o", library, *sources],
        ["gcc", "-std=c11", *flags, "-o", selftest, *sources, os.path.join(MODEL, "model_selftest.c")],
        ["g++", "-std=c++17", *flags, "-x", "c++", "-fsyntax-only", *sources],
    ]
    compiles = [subprocess.Popen(step, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True) for step in steps]
    built = True
    for step, process in zip(steps, compiles):
        _, errors = process.communicate()
        print("model-check: " + " ".join(os.path.basename(part) if part.startswith(ROOT) else part for part in step))
        clean = process.returncode == 0 and errors.strip() == ""
        if not clean:
            print(errors)
        check(clean, f"{step[0]} {step[1]} build without warnings")
        built &= process.returncode == 0
    if not built:
        return None, None
    return ctypes.CDLL(library), selftest


def bind(model):
    byte_array = ctypes.POINTER(ctypes.c_ubyte)
    model.sm_syndromes_col.argtypes = [byte_array, byte_array]
    model.sm_syndromes_col.restype = None
    model.sm_col_decode.argtypes = [byte_array, ctypes.c_int, byte_array, byte_array]
    model.sm_col_decode.restype = ctypes.c_int


# galois and reedsolo hold a codeword as a list with the highest-degree coefficient first. The model's row r
# has locator alpha^(254-r), so row 0 is that first coefficient and row 254 the constant term. In a row,
# column c has locator alpha^(174-c), so column 0 comes first and the shortened code is padded in front.
GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
C2_GALOIS = galois.ReedSolomon(255, 224, field=GF, alpha=GF(2), c=1)
C1_GALOIS = galois.ReedSolomon(255, 253, field=GF, alpha=GF(2), c=1)
C2_REEDSOLO = reedsolo.RSCodec(31, nsize=255, fcr=1, prim=0x11D, generator=2)
C1_REEDSOLO = reedsolo.RSCodec(2, nsize=255, fcr=1, prim=0x11D, generator=2)
C1_PAD = 255 - COLS


def model_block(model, seed):
    rng = random.Random(seed)
    handle = model.sm_block_new(seed)
    for k in range(USER_BYTES):
        model.sm_set_user(handle, k, rng.randrange(256))
    encoded = model.sm_encode(handle)
    block = [[model.sm_sent_byte(handle, row, col) for col in range(COLS)] for row in range(ROWS)]
    model.sm_block_free(handle)
    return encoded, block


def check_encoder(seed):
    """Return the (condition, name) results of one encoded block."""
    results = []
    encoded, block = model_block(MODEL_LIBRARY, seed)
    results.append((encoded == 1, f"seed {seed}: model's own syndrome check"))

    # C2 over rows 0..254 against both packages
    columns = [[block[row][col] for row in range(255)] for col in range(COLS)]
    galois_words = C2_GALOIS.encode(GF([column[:DATA_ROWS] for column in columns])).tolist()
    galois_ok = galois_words == columns
    reedsolo_ok = True
    extension_ok = True
    for col, column in enumerate(columns):
        reedsolo_ok &= list(C2_REEDSOLO.encode(bytearray(column[:DATA_ROWS]))) == column
        parity = 0
        for value in column:
            parity ^= value
        extension_ok &= block[255][col] == parity
    results.append((galois_ok, f"seed {seed}: C2 rows 0..254 equal galois RS(255,224)"))
    results.append((reedsolo_ok, f"seed {seed}: C2 rows 0..254 equal reedsolo RS(255,224)"))
    results.append((extension_ok, f"seed {seed}: extension row is the XOR of rows 0..254"))

    # C1 on every row, shortened by padding zeros in front
    messages = [[0] * C1_PAD + block[row][:DATA_COLS] for row in range(ROWS)]
    galois_words = C1_GALOIS.encode(GF(messages)).tolist()
    galois_ok = [word[C1_PAD:] for word in galois_words] == block
    reedsolo_ok = True
    for row in range(ROWS):
        reedsolo_ok &= list(C1_REEDSOLO.encode(bytearray(messages[row])))[C1_PAD:] == block[row]
    results.append((galois_ok, f"seed {seed}: C1 rows equal galois shortened RS(255,253)"))
    results.append((reedsolo_ok, f"seed {seed}: C1 rows equal reedsolo shortened RS(255,253)"))
    return results


def model_decode(model, column, erasures):
    byte_array = ctypes.c_ubyte * 256
    received = byte_array(*column)
    syndromes = (ctypes.c_ubyte * 32)()
    erase_rows = (ctypes.c_ubyte * 32)(*(erasures + [0] * (32 - len(erasures))))
    errors = byte_array()
    model.sm_syndromes_col(received, syndromes)
    if not model.sm_col_decode(syndromes, len(erasures), erase_rows, errors):
        return None
    return [column[row] ^ errors[row] for row in range(256)]


def draw_patterns(trials, seed):
    """Draw every pattern in one random sequence, so that the patterns do not depend on the workers."""
    rng = random.Random(seed)
    patterns = []
    for _ in range(trials):
        message = [rng.randrange(256) for _ in range(DATA_ROWS)]
        codeword = list(C2_REEDSOLO.encode(bytearray(message)))
        parity = 0
        for value in codeword:
            parity ^= value
        truth = codeword + [parity]

        # random errors and erasures on rows 0..254 within the reedsolo capacity 2v + eps <= 31
        eps = rng.randrange(0, 32)
        errors = rng.randrange(0, (31 - eps) // 2 + 1)
        rows = rng.sample(range(255), eps + errors)
        erasures = sorted(rows[:eps])
        received = list(truth)
        for row in erasures:
            received[row] = rng.randrange(256)
        for row in rows[eps:]:
            received[row] ^= rng.randrange(1, 256)

        # the extra syndrome S_0 reaches 2v + eps = 32 with the extension row in the pattern
        eps = 2 * rng.randrange(0, 17)
        errors = (32 - eps) // 2
        rows = rng.sample(range(256), eps + errors)
        full_erasures = sorted(rows[:eps])
        full_received = list(truth)
        for row in full_erasures:
            full_received[row] = rng.randrange(256)
        for row in rows[eps:]:
            full_received[row] ^= rng.randrange(1, 256)
        patterns.append((truth, received, erasures, full_received, full_erasures))
    return patterns


def judge_patterns(patterns):
    """Return the counts (agree, model wrong, reedsolo wrong, full wrong) of a list of patterns."""
    agree = 0
    model_wrong = 0
    reedsolo_wrong = 0
    full_wrong = 0
    for truth, received, erasures, full_received, full_erasures in patterns:
        codeword = truth[:255]
        model_result = model_decode(MODEL_LIBRARY, received, erasures)
        try:
            reedsolo_result = list(C2_REEDSOLO.decode(bytearray(received[:255]), erase_pos=erasures)[1])
        except reedsolo.ReedSolomonError:
            reedsolo_result = None
        model_wrong += model_result != truth
        reedsolo_wrong += reedsolo_result != codeword
        agree += model_result is not None and reedsolo_result == model_result[:255]
        full_wrong += model_decode(MODEL_LIBRARY, full_received, full_erasures) != truth
    return agree, model_wrong, reedsolo_wrong, full_wrong


def check_decoder(pool, workers, trials, seed):
    print(f"model-check: column decoder, {trials} patterns, seed {seed}")
    patterns = draw_patterns(trials, seed)
    size = -(-trials // (4 * workers))
    chunks = [patterns[start : start + size] for start in range(0, trials, size)]
    agree = model_wrong = reedsolo_wrong = full_wrong = 0
    for counts in pool.map(judge_patterns, chunks):
        agree += counts[0]
        model_wrong += counts[1]
        reedsolo_wrong += counts[2]
        full_wrong += counts[3]
    check(model_wrong == 0, f"model corrects {trials} patterns within 2v + eps <= 31")
    check(reedsolo_wrong == 0, f"reedsolo corrects the same {trials} patterns")
    check(agree == trials, f"model and reedsolo agree on {agree} of {trials} patterns")
    check(full_wrong == 0, f"model corrects {trials} patterns at 2v + eps = 32 with row 255 in play")


def main():
    global MODEL_LIBRARY
    MODEL_LIBRARY, selftest = build()
    if MODEL_LIBRARY is None:
        print(f"model-check: {passed} passed, {failed + 1} failed")
        return 1
    bind(MODEL_LIBRARY)
    MODEL_LIBRARY.sm_init(1)

    # Start the self-test, then spread the encoder blocks and the decoder patterns over forked
    # workers, which inherit the loaded model
    selftest_run = subprocess.Popen([selftest, "1"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    workers = max(1, int(os.environ.get("JOBS") or os.cpu_count() or 1))
    with multiprocessing.get_context("fork").Pool(workers) as pool:
        seeds = [1, 2, 3]
        for seed, results in zip(seeds, pool.map(check_encoder, seeds)):
            print(f"model-check: encoder block, seed {seed}")
            for condition, name in results:
                check(condition, name)
        check_decoder(pool, workers, 2000, 11)

    print("model-check: model self-test")
    output, _ = selftest_run.communicate()
    print(output.rstrip())
    check(selftest_run.returncode == 0, "model self-test")

    print(f"model-check: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
