from mgzmodel import randomcase


def random_case(seed):
    return {
        "frames": [{"stream": 0, "code": 0, "tables": 0}],
        "random_frames": {
            "seed": seed,
            "count": 40,
            "streams": [0, 3],
            "esn0_spread_db": 1.0,
            "modes": [
                {"code": 0, "tables": 0, "modcod": 1, "esn0_db": 3.0},
                {"code": 1, "tables": 2, "modcod": 5, "esn0_db": 12.0},
            ],
        },
    }


def test_expand_appends_drawn_frames():
    frames = randomcase.expand(random_case(4))["frames"]
    assert len(frames) == 41
    assert frames[0] == {"stream": 0, "code": 0, "tables": 0}
    drawn = frames[1:]
    assert {f["stream"] for f in drawn} == {0, 3}
    assert {(f["code"], f["tables"], f["modcod"]) for f in drawn} == {(0, 0, 1), (1, 2, 5)}
    for f in drawn:
        base = 3.0 if f["code"] == 0 else 12.0
        assert base <= f["esn0_db"] < base + 1.0


def test_expand_is_fixed_by_its_seed():
    assert randomcase.expand(random_case(4)) == randomcase.expand(random_case(4))
    assert randomcase.expand(random_case(4)) != randomcase.expand(random_case(5))


def test_case_without_random_frames_is_unchanged():
    case = {"frames": [{"stream": 1}]}
    assert randomcase.expand(case) is case
