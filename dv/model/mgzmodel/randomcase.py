"""Random frame lists for the top-level mixes.

A case with a ``random_frames`` entry gets that many frames appended to its
frame list, each drawn from the case's own seed: a stream from ``streams``
and a mode (code slot, table set, MODCOD and Es/N0) from ``modes``.
"""

import numpy as np


def expand(case):
    spec = case.get("random_frames")
    if spec is None:
        return case
    rng = np.random.default_rng(spec["seed"])
    streams = spec["streams"]
    modes = spec["modes"]
    frames = list(case.get("frames", []))
    for _ in range(spec["count"]):
        stream = streams[int(rng.integers(len(streams)))]
        mode = modes[int(rng.integers(len(modes)))]
        frame = {
            "stream": stream,
            "code": mode["code"],
            "tables": mode["tables"],
            "modcod": mode["modcod"],
            "esn0_db": mode["esn0_db"] + float(rng.uniform(0.0, spec.get("esn0_spread_db", 0.0))),
        }
        frames.append(frame)
    expanded = dict(case)
    expanded["frames"] = frames
    return expanded
