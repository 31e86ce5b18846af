"""Readers and writers for the case and testbench files."""

import json
import os
import warnings

import numpy as np



class FileError(Exception):
    pass


def write_pairs(path, pairs):
    with open(path, "w") as handle:
        for key, value in pairs.items():
            handle.write(f"{key} {int(value)}\n")


def read_pairs(path):
    if not os.path.isfile(path):
        raise FileError(f"{os.path.basename(path)}: missing")
    out = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 2:
                raise FileError(f"{os.path.basename(path)}:{number}: expected NAME VALUE")
            try:
                out[fields[0]] = int(fields[1], 0)
            except ValueError:
                raise FileError(f"{os.path.basename(path)}:{number}: bad value {fields[1]!r}")
    return out


def read_table(path, columns, allow_empty=True):
    """Integer table with a fixed column count; returns (rows, columns) int64."""
    if not os.path.isfile(path):
        raise FileError(f"{os.path.basename(path)}: missing")
    try:
        with warnings.catch_warnings():
            warnings.simplefilter("ignore", UserWarning)
            data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    except ValueError as err:
        raise FileError(f"{os.path.basename(path)}: unparsable ({err})")
    if data.size == 0:
        if not allow_empty:
            raise FileError(f"{os.path.basename(path)}: empty")
        return np.zeros((0, columns), dtype=np.int64)
    if data.shape[1] != columns:
        raise FileError(f"{os.path.basename(path)}: {data.shape[1]} columns, expected {columns}")
    return data


def write_rows(path, values):
    """Integer rows as np.savetxt(path, values, fmt="%d") writes them, in one formatting pass."""
    values = np.asarray(values, dtype=np.int64)
    line = " ".join(["%d"] * values.shape[1]) + "\n"
    with open(path, "w") as handle:
        handle.write((line * len(values)) % tuple(values.ravel().tolist()))


def write_rf(path, rf):
    values = np.empty((rf.shape[0], 4), dtype=np.int64)
    values[:, 0] = np.floor(rf[:, 0].real + 0.5)
    values[:, 1] = np.floor(rf[:, 0].imag + 0.5)
    values[:, 2] = np.floor(rf[:, 1].real + 0.5)
    values[:, 3] = np.floor(rf[:, 1].imag + 0.5)
    write_rows(path, values)
    return values


def read_rf(path):
    values = read_table(path, 4, allow_empty=False)
    return np.stack([values[:, 0] + 1j * values[:, 1], values[:, 2] + 1j * values[:, 3]], axis=1)


def save_model(path, case, seed, starts, genie, tx):
    arrays = {"case": np.array(json.dumps(case)), "seed": np.array(seed), "starts": np.array(starts)}
    for key, value in genie.items():
        arrays["genie_" + key] = np.asarray(value)
    for i, record in enumerate(tx):
        for key in ("cells", "payload", "addr_bits", "tps_bits"):
            arrays[f"tx{i}_{key}"] = record[key]
    np.savez_compressed(path, **arrays)


def load_model(path):
    if not os.path.isfile(path):
        raise FileError("model.npz: missing")
    try:
        data = np.load(path)
        case = json.loads(str(data["case"]))
        genie = {key[6:]: data[key] for key in data.files if key.startswith("genie_")}
        genie = {k: (v.item() if v.ndim == 0 else v) for k, v in genie.items()}
        tx = []
        for i in range(len(case["segments"])):
            tx.append({key: data[f"tx{i}_{key}"] for key in ("cells", "payload", "addr_bits", "tps_bits")})
        return case, int(data["seed"]), [int(s) for s in data["starts"]], genie, tx
    except (KeyError, ValueError, OSError) as err:
        raise FileError(f"model.npz: unreadable ({err})")
