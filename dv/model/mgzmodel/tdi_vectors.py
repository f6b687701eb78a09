"""Vector files for the time deinterleaver's unit testbench.

Each case of the case list becomes one text file. Its TI blocks carry random
FEC blocks of 32-bit cells, interleaved by the transmitter model, and the
expectations that follow from the take checks of doc/tdi.rst, from the
deinterleaver model and from the LPDDR layout. The deinterleaver model must
give back the FEC blocks that were sent, or no file is written.

File records, one a line, numbers in decimal and cells in hex:

    gen N_D TAPS PERM_0 .. PERM_13
    block FIELD=VALUE ...
    cells COUNT, then COUNT cells eight a line (the TI block in row order)
    fec R ERR ADMIT SHIFT, then N_cells cells when ADMIT and ERR is 0
    end
"""

import argparse
import json
import os
import sys

import numpy as np

from . import timeinterleave as ti

LEGAL_BITS = (2, 3, 4, 5, 6, 8, 9, 10, 12)
COUNT_BITS = 20
NFEC_FIELD_BITS = 16
REGION_UNIT = 128
PERM_SLOTS = 14
REGION_STRIDE = 1 << 26

# frame error codes of mgz_pkg
ERR_NONE = 0
ERR_TABLE = 1
ERR_CELL_READ = 2
ERR_CELL_COUNT = 3
ERR_CODE_INVALID = 4
ERR_DDR_WRITE = 5
ERR_DDR_READ = 6

INJECT_NONE = 0
INJECT_COPY = 1
INJECT_WRITE = 2
INJECT_READ = 3
INJECT_SHORT = 4

ALL_GENERATORS = 0x1F


def frame_length(frame):
    return {"normal": ti.N_NORMAL, "short": ti.N_SHORT}[frame]


def take_error(block, region_size):
    """The take checks in their order; returns the error and the shape."""
    if not block.get("code_valid", 1):
        return ERR_CODE_INVALID
    bits = block["bits"]
    if bits not in LEGAL_BITS:
        return ERR_TABLE
    n_cells = frame_length(block["frame"]) // bits
    n_fec = block["n_fec"]
    if block["cell_count"] != n_fec * n_cells:
        return ERR_CELL_COUNT
    cols = block["cols"]
    mask = block.get("gen_valid", ALL_GENERATORS)
    generators = {n_d: g for n_d, g in ti.TEAM_GENERATORS.items() if mask >> (n_d - 11) & 1}
    try:
        ti.check_take(n_cells, n_fec, cols, region_size * REGION_UNIT // 2, generators)
    except ti.TableError:
        return ERR_TABLE
    return ERR_NONE


def admitted(policy, n_fec, r):
    if policy == "all":
        return True
    if policy == "sample":
        return r < 3 or r >= n_fec - 3 or r % 17 == 5
    raise ValueError("admit policy %r" % policy)


def default_cell_count(block):
    if block["bits"] not in LEGAL_BITS:
        return 0
    return block["n_fec"] * (frame_length(block["frame"]) // block["bits"])


def region_sizes(case):
    """Each stream keeps one region size in a case, so that its two TI
    buffers never move under a TI block still in them."""
    given = dict((int(s), v) for s, v in case.get("region_size", {}).items())
    sizes = dict(given)
    for block in case["blocks"]:
        stream = block.get("stream", 0)
        if stream in given or block["bits"] not in LEGAL_BITS:
            continue
        n_cells = frame_length(block["frame"]) // block["bits"]
        try:
            layout = ti.Layout(n_cells, block["n_fec"], block["cols"])
        except ti.TableError:
            continue
        need = 2 * -(-layout.size_bytes // REGION_UNIT)
        sizes[stream] = max(sizes.get(stream, 0), need)
    return sizes


def write_cells(out, cells):
    cells = np.asarray(cells, dtype=np.uint32)
    text = np.char.mod("%08x", cells)
    for start in range(0, text.size, 8):
        out.write(" ".join(text[start : start + 8]) + "\n")


def normalized(block):
    block = dict(block)
    block.setdefault("stream", 0)
    block.setdefault("cols", ti.COLS_T2)
    block.setdefault("frame", "normal")
    block.setdefault("cell_count", default_cell_count(block))
    # the descriptor's count field keeps its low bits only
    block["cell_count"] &= (1 << COUNT_BITS) - 1
    return block


def block_record(out, rng, index, block, sizes):
    stream = block["stream"]
    region_base = (stream + 1) * REGION_STRIDE // REGION_UNIT
    region_size = block.get("region_size_override", sizes.get(stream, 2))
    err = take_error(block, region_size)
    n_fec_field = block["n_fec"] & ((1 << NFEC_FIELD_BITS) - 1)
    frames = block["n_fec"] if 1 <= block["n_fec"] <= ti.MAX_N_FEC else 1
    inject = block.get("inject", {})
    is_short = int(block["frame"] == "short")

    # descriptor fields that ride with every FEC block
    fields = {
        "stream": stream,
        "n_fec": n_fec_field,
        "cell_count": block["cell_count"],
        "code_valid": block.get("code_valid", 1),
        "bits": block["bits"],
        "is_short": is_short,
        "cols": block["cols"],
        "region_base": region_base,
        "region_size": region_size,
        "gen_valid": block.get("gen_valid", ALL_GENERATORS),
        "code_slot": index % 32,
        "code_bank": index % 2,
        "table_set": (7 * index + 3) % 32,
        "table_bank": (index // 2) % 2,
        "modcod": int(rng.integers(0, 128)),
        "noise_scale": int(rng.integers(0, 1 << 16)),
        "err": err,
        "frames": frames,
    }

    if err != ERR_NONE:
        fields.update(
            n_cells=0, written=0, written_max=0, read=0, tile=0, inject=INJECT_NONE, inject_arg=0, cells=0
        )
        out.write("block " + " ".join("%s=%d" % item for item in fields.items()) + "\n")
        out.write("cells 0\n")
        for r in range(frames):
            out.write("fec %d %d 0 0\n" % (r, err))
        out.write("end\n")
        return

    n_cells = frame_length(block["frame"]) // block["bits"]
    n_fec = block["n_fec"]
    cols = block["cols"]
    layout = ti.Layout(n_cells, n_fec, cols)
    sent = rng.integers(0, 1 << 32, size=(n_fec, n_cells), dtype=np.int64)
    stream_cells = ti.transmit(sent, cols=cols)
    received, buffer = ti.receive(stream_cells, n_cells, n_fec, cols=cols)
    if not np.array_equal(received, sent):
        raise AssertionError("case block %d: the deinterleaver model does not give back the FEC blocks" % index)
    written, read = layout.traffic()
    if (buffer.bytes_written, buffer.bytes_read) != (written, read):
        raise AssertionError("case block %d: the TI buffer's byte counts differ from the layout's" % index)
    shift_list = ti.shifts(n_cells, n_fec)

    # injected faults and the FEC block errors they cause
    fec_err = [ERR_NONE] * n_fec
    kind, arg = INJECT_NONE, 0
    written_max = written
    if "copy_error_beat" in inject:
        kind, arg = INJECT_COPY, inject["copy_error_beat"]
        if not 0 <= arg < -(-n_fec * n_cells // 4) - 1:
            raise ValueError("copy error beat %d leaves no beat due after it" % arg)
        fec_err = [ERR_CELL_READ] * n_fec
    elif "copy_beats" in inject:
        # the copy ends early with no error beat; only the bands it completes
        # may be written
        kind, arg = INJECT_SHORT, inject["copy_beats"]
        if not 1 <= arg < -(-n_fec * n_cells // 4):
            raise ValueError("a short copy of %d beats is not short" % arg)
        band_cells = layout.tile * layout.n_c
        written_max = 4 * arg // band_cells * layout.pitch
        fec_err = [ERR_CELL_READ] * n_fec
    elif "write_error_burst" in inject:
        kind, arg = INJECT_WRITE, inject["write_error_burst"] * ti.BURST_BYTES
        if arg >= layout.size_bytes:
            raise ValueError("write error burst past the TI block")
        fec_err = [ERR_DDR_WRITE] * n_fec
    elif "read_error" in inject:
        r, band = inject["read_error"]
        start, end = layout.read_range(r, band)
        kind, arg = INJECT_READ, start - start % ti.BURST_BYTES
        for other in range(n_fec):
            bursts = layout.read_bursts(other)
            if other != r and arg in bursts:
                raise ValueError("read error burst at %d is shared with FEC block %d" % (arg, other))
        fec_err[r] = ERR_DDR_READ
    policy = block.get("admit", "all")

    fields.update(
        n_cells=n_cells,
        written=written,
        written_max=written_max,
        read=read,
        tile=layout.tile,
        inject=kind,
        inject_arg=arg,
        cells=stream_cells.size,
    )
    out.write("block " + " ".join("%s=%d" % item for item in fields.items()) + "\n")
    out.write("cells %d\n" % stream_cells.size)
    write_cells(out, stream_cells)
    for r in range(n_fec):
        admit = int(admitted(policy, n_fec, r) and fec_err[r] == ERR_NONE)
        out.write("fec %d %d %d %d\n" % (r, fec_err[r], admit, shift_list[r]))
        if admit:
            write_cells(out, sent[r])
    out.write("end\n")


def write_case(path, case, seed):
    rng = np.random.default_rng([seed, case.get("seed", 0)])
    case = dict(case, blocks=[normalized(block) for block in case["blocks"]])
    sizes = region_sizes(case)
    with open(path + ".tmp", "w") as out:
        for n_d, generator in sorted(ti.TEAM_GENERATORS.items()):
            perm = list(generator.permutation) + [0] * (PERM_SLOTS - len(generator.permutation))
            out.write("gen %d %d %s\n" % (n_d, generator.taps, " ".join(str(p) for p in perm)))
        for index, block in enumerate(case["blocks"]):
            block_record(out, rng, index, block, sizes)
        out.write("done\n")
    os.replace(path + ".tmp", path)


def expand(case):
    """A case may give its blocks by a generated list."""
    if "random" not in case:
        return case
    spec = case["random"]
    rng = np.random.default_rng(spec["seed"])
    blocks = []
    sizes = sorted(set(ti.T2_N_CELLS.items()))
    for _ in range(spec["blocks"]):
        (length, bits), n_cells = sizes[rng.integers(len(sizes))]
        cols = [c for c in range(1, 9) if n_cells % c == 0][rng.integers(len([c for c in range(1, 9) if n_cells % c == 0]))]
        block = {
            "stream": int(rng.integers(spec["streams"])),
            "frame": "normal" if length == ti.N_NORMAL else "short",
            "bits": bits,
            "n_fec": int(rng.integers(1, spec["max_n_fec"] + 1)),
            "cols": cols,
        }
        blocks.append(block)
    # some descriptors name a code slot that is not valid
    every = spec.get("invalid_every", 0)
    for index, block in enumerate(blocks):
        if every and index % every == every - 1:
            block["code_valid"] = 0
    # and some copies meet a read error halfway; a read error on the LPDDR
    # port could fall on a fill that a withdrawal drops, so it is left out
    every = spec.get("copy_error_every", 0)
    for index, block in enumerate(blocks):
        if every and index % every == every - 2 and block.get("code_valid", 1):
            n_cells = frame_length(block["frame"]) // block["bits"]
            block["inject"] = {"copy_error_beat": block["n_fec"] * n_cells // 8}
    # every stream keeps one COLS, as a PLP does
    cols_of = {}
    for block in blocks:
        cols_of.setdefault(block["stream"], block["cols"])
        n_cells = frame_length(block["frame"]) // block["bits"]
        if n_cells % cols_of[block["stream"]] == 0:
            block["cols"] = cols_of[block["stream"]]
    return dict(case, blocks=blocks)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", help="case list (JSON)")
    parser.add_argument("--into", required=True, help="folder for the vector files")
    parser.add_argument("--only", nargs="*", help="case names")
    args = parser.parse_args(argv)
    with open(args.cases) as handle:
        spec = json.load(handle)
    os.makedirs(args.into, exist_ok=True)
    for case in spec["cases"]:
        if args.only and case["name"] not in args.only:
            continue
        write_case(os.path.join(args.into, case["name"] + ".txt"), expand(case), spec["seed"])
        print("wrote", case["name"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
