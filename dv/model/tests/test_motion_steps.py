# =============================================================================
# test_motion_steps.py : motion corrector steps against exact and float64
# =============================================================================
import json
import math
import pathlib
import random
from math import isqrt

import pytest

from ao_model.motion import numerics as nm
from ao_model.motion import steps as st
from ao_model.motion import unit_cases

GEOMETRY = st.Geometry()


def random_pose(rng, degrees=15.0, millimetres=30.0):
    """Quaternion in Q1.22 and translation in Q9.16 of a random rigid move."""
    while True:
        axis = [rng.gauss(0.0, 1.0) for _ in range(3)]
        size = math.sqrt(sum(c * c for c in axis))
        if size > 1e-3:
            break
    half = math.radians(rng.uniform(-degrees, degrees)) / 2
    quaternion = [math.cos(half)] + [math.sin(half) * c / size for c in axis]
    quaternion = [round(c * (1 << 22)) for c in quaternion]
    translation = [round(rng.uniform(-millimetres, millimetres) * 65536)
                   for _ in range(3)]
    return quaternion, translation


# -----------------------------------------------------------------------------
# Tables and leaves
# -----------------------------------------------------------------------------
def test_tables():
    assert st.ATAN[0] == 1 << 29
    for i in range(st.CORDIC_ITER):
        exact = (1 << 32) * math.atan(2.0 ** -i) / (2 * math.pi)
        assert abs(st.ATAN[i] - exact) <= 0.5 + 1e-6
    gain = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(st.CORDIC_ITER))
    assert abs(st.KINV - (1 << 32) / gain) <= 0.5 + 1e-6
    assert st.RCP[0] == round((1 << 38) / 129) and len(st.RCP) == 64
    assert sorted(st.RSQ) == list(range(32, 128))
    for j, seed in st.RSQ.items():
        assert abs(seed - (1 << 34) / math.sqrt(2 * j + 1)) <= 0.5 + 1e-6


def test_rounding_helpers():
    assert st.rnd(3, 1) == 2 and st.rnd(-3, 1) == -1 and st.rnd(-5, 2) == -1
    assert st.sat(1 << 40, 29) == (1 << 28) - 1
    assert st.sat(-(1 << 40), 29) == -(1 << 28)
    assert st.signed(0xFFFFFFFF, 32) == -1 and st.signed(5, 32) == 5


def test_recip_accuracy():
    rng = random.Random(11)
    values = [1, 2, 3, (1 << 20) - 1, 1 << 20, (1 << 31) - 1]
    values += [rng.randrange(1, 1 << 31) for _ in range(3000)]
    for a in values:
        y, p = st.recip(a)
        assert p == a.bit_length() - 1
        assert abs(y * a - (1 << (31 + p))) < (1 << (31 + p)) * 2.0 ** -27


def test_root_accuracy():
    rng = random.Random(12)
    values = [0, 1, 2, 3, 4, (1 << 62) - 1, 1 << 30, (1 << 30) - 1]
    values += [rng.randrange(0, 1 << rng.randrange(1, 63)) for _ in range(3000)]
    for value in values:
        result = st.root(value)
        exact = math.sqrt(value)
        assert abs(result - exact) <= 0.5 + exact * 2.0 ** -26
        # Perfect squares of small roots come out exact
        if value < 1 << 40 and isqrt(value) ** 2 == value:
            assert result == isqrt(value)


def test_rotate_and_angle():
    rng = random.Random(13)
    x0 = st.rnd(GEOMETRY.radius * st.KINV, 26)
    radius_mm = GEOMETRY.radius / 65536
    for _ in range(2000):
        phi = rng.randrange(1 << 32)
        x, y = st.rotate(phi, x0)
        turns = phi / (1 << 32)
        assert abs(x / 65536 - radius_mm * math.cos(2 * math.pi * turns)) < 1e-4
        assert abs(y / 65536 - radius_mm * math.sin(2 * math.pi * turns)) < 1e-4
        # The residual of 24 iterations is below ATAN[23], about 82 units
        error = st.signed(st.angle(x, y) - phi, 32)
        assert abs(error) < 128


def test_angle_axes():
    r = 400 << 16
    for point, quarter in (((r, 0), 0), ((0, r), 1), ((-r, 0), 2), ((0, -r), 3)):
        assert abs(st.signed(st.angle(*point) - quarter * (1 << 30), 32)) < 128


# -----------------------------------------------------------------------------
# Endpoint step
# -----------------------------------------------------------------------------
def test_identity_matrix_and_transform():
    assert st.pose_matrix(1 << 22, 0, 0, 0) == st.IDENTITY_MATRIX
    point = (123456, -7654321, 99)
    assert st.transform(st.IDENTITY_MATRIX, (0, 0, 0), point) == point
    assert st.transform(st.IDENTITY_MATRIX, (1, -2, 3), point) == (
        123457, -7654323, 102)


def test_crystal_z():
    assert st.crystal_position(0, 0, GEOMETRY)[2] == -127 * 2 * 65536
    assert st.crystal_position(127, 0, GEOMETRY)[2] == 127 * 2 * 65536


# -----------------------------------------------------------------------------
# Intersection and re-binning
# -----------------------------------------------------------------------------
def test_fov_edge_and_smallest_a():
    mm = 65536
    # A horizontal line at exactly FOV_RADIUS is kept, one unit out is not
    for y, miss in ((360 * mm, False), (360 * mm - 1, False), (360 * mm + 1, True)):
        terms = st.intersect_terms((-300 * mm, y, 0), (300 * mm, y, 0), 0, 0, GEOMETRY)
        assert terms["miss"] == miss
    for dx, miss in (((1 << 22) - 2, True), ((1 << 22) - 1, False), (1 << 22, False)):
        terms = st.intersect_terms((0, 0, 0), (dx, 0, 0), 0, 0, GEOMETRY)
        assert terms["miss"] == miss
    assert st.intersect((5, 7, -100), (5, 7, 100), 0, 0, GEOMETRY).miss


def test_rebin_limits():
    mm = 65536
    on_axis = (400 * mm, 0)
    # Ring 0 starts at z = -RC x 2 mm at a pitch of 4 mm
    low = -128 * 2 * mm
    assert st.ring_of(on_axis + (low,), GEOMETRY) == 0
    assert st.ring_of(on_axis + (low - 1,), GEOMETRY) == -1
    assert st.ring_of(on_axis + (-low - 1,), GEOMETRY) == 127
    assert st.ring_of(on_axis + (-low,), GEOMETRY) == 128
    # Bin 511 ends at 511.5 bins of 2 mm
    edge = 1023 * mm
    assert st.tof_bin(edge - 1, GEOMETRY) == 511 and st.tof_bin(edge, GEOMETRY) == 512
    assert st.tof_bin(-edge, GEOMETRY) == -511 and st.tof_bin(-edge - 1, GEOMETRY) == -512
    kept = st.rebin(on_axis + (0,), on_axis + (0,), edge - 1, GEOMETRY)
    assert kept.drop == st.DROP_NONE
    assert st.rebin(on_axis + (0,), on_axis + (0,), edge, GEOMETRY).drop == st.DROP_TOF
    both = st.rebin(on_axis + (low - 1,), on_axis + (0,), edge, GEOMETRY)
    assert both.drop == st.DROP_AXIAL
    assert st.rebin(None, None, None, GEOMETRY, miss=True).drop == st.DROP_MISS


def test_identity_reproduces_events():
    rng = random.Random(14)
    kept = 0
    pairs = [(0, 512), (1023, 511), (0, 1), (256, 768), (128, 640)]
    pairs += [(rng.randrange(1024), rng.randrange(1024)) for _ in range(1500)]
    for number, (index_a, index_b) in enumerate(pairs):
        ring_a, ring_b = number % 128, (number * 37 + 5) % 128
        tof = rng.randrange(-511, 512)
        result = st.correct(ring_a, index_a, ring_b, index_b, tof,
                            st.IDENTITY_MATRIX, (0, 0, 0), GEOMETRY)
        if result.drop == st.DROP_MISS:
            continue
        kept += 1
        assert result == st.Rebin(st.DROP_NONE, ring_a, index_a, ring_b, index_b, tof)
    assert kept > 1000


# -----------------------------------------------------------------------------
# Against a float64 path of the same steps
# -----------------------------------------------------------------------------
def float_event(ring_a, index_a, ring_b, index_b, tof, quaternion, translation,
                geometry):
    """Unrounded index, ring and TOF values and the quantities tested."""
    mm = 65536.0
    radius = geometry.radius / mm
    fov = geometry.fov_radius / mm
    pitch = geometry.ring_pitch / mm

    def crystal(ring, index):
        phi = 2 * math.pi * (geometry.phi0 / 2.0 ** 32 + index / geometry.crystals)
        z = (ring - (geometry.ring_count - 1) / 2) * pitch
        return [radius * math.cos(phi), radius * math.sin(phi), z]

    w, x, y, z = (c / 2.0 ** 22 for c in quaternion)
    matrix = [[1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)],
              [2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x)],
              [2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)]]
    shift = [t / mm for t in translation]
    a0, b0 = crystal(ring_a, index_a), crystal(ring_b, index_b)
    length = math.dist(a0, b0)
    a1 = [sum(m * p for m, p in zip(row, a0)) + t for row, t in zip(matrix, shift)]
    b1 = [sum(m * p for m, p in zip(row, b0)) + t for row, t in zip(matrix, shift)]
    centre = [(p + q) / 2 for p, q in zip(a1, b1)]
    d = [q - p for p, q in zip(a1, b1)]
    a = d[0] ** 2 + d[1] ** 2
    h = centre[0] * d[0] + centre[1] * d[1]
    rho = math.sqrt(max(centre[0] ** 2 + centre[1] ** 2 - h * h / a, 0.0)) if a else 0.0
    values = {"rho": rho, "transverse": math.sqrt(a)}
    if a == 0 or rho >= radius:
        return values
    c = centre[0] ** 2 + centre[1] ** 2 - radius ** 2
    root_d = math.sqrt(h * h - a * c)
    ends = [[ci + u * di for ci, di in zip(centre, d)]
            for u in ((-h - root_d) / a, (root_d - h) / a)]
    for name, point in zip("ab", ends):
        turns = math.atan2(point[1], point[0]) / (2 * math.pi) - geometry.phi0 / 2.0 ** 32
        values["index_" + name] = (turns % 1.0) * geometry.crystals
        values["ring_" + name] = point[2] / pitch + (geometry.ring_count - 1) / 2
    values["tof"] = tof + length * h / a / (geometry.tof_bin_width / mm)
    return values


def near_boundary(value, band):
    return abs(value - math.floor(value) - 0.5) < band


def test_random_poses_against_float64():
    rng = random.Random(15)
    band = 1.0 / 256
    compared = near = 0
    for _ in range(12):
        quaternion, translation = random_pose(rng)
        matrix = st.pose_matrix(*quaternion)
        for _ in range(150):
            event = (rng.randrange(128), rng.randrange(1024), rng.randrange(128),
                     rng.randrange(1024), rng.randrange(-511, 512))
            result = st.correct(*event, matrix, translation, GEOMETRY)
            real = float_event(*event, quaternion, translation, GEOMETRY)
            fov = GEOMETRY.fov_radius / 65536
            real_miss = real["rho"] > fov or real["transverse"] < 64 or "tof" not in real
            if abs(real["rho"] - fov) < band or abs(real["transverse"] - 64) < band:
                continue
            assert (result.drop == st.DROP_MISS) == real_miss
            if real_miss:
                continue
            rings = (real["ring_a"], real["ring_b"])
            if any(ring < -0.5 - band or ring > GEOMETRY.ring_count - 0.5 + band
                   for ring in rings):
                assert result.drop == st.DROP_AXIAL
                continue
            if any(near_boundary(ring, band) for ring in rings):
                continue
            compared += 1
            for name, got in (("index_a", result.index_a), ("index_b", result.index_b),
                              ("ring_a", result.ring_a), ("ring_b", result.ring_b),
                              ("tof", result.tof)):
                value = real[name]
                if name.startswith("index") and value > GEOMETRY.crystals - 0.5:
                    value -= GEOMETRY.crystals
                if near_boundary(value, band):
                    near += 1
                    assert abs(got - value) < 1.0
                else:
                    assert got == math.floor(value + 0.5), name
    assert compared > 1000
    assert near < compared


def test_terms_stay_in_format():
    """Moved crystal pairs within the limits of section 5, under poses of unit
    norm, keep every term in its format."""
    rng = random.Random(16)
    for _ in range(40):
        geometry = st.host_reciprocals(st.Geometry(
            radius=rng.randrange(128 << 16, 512 << 16),
            ring_count=rng.randrange(1, 129),
            ring_pitch=rng.randrange(1 << 16, 8 << 16),
            crystals=rng.randrange(100, 1025),
            phi0=rng.randrange(1 << 32)))
        geometry = geometry._replace(fov_radius=geometry.radius * 9 // 10)
        quaternion, _ = random_pose(rng, degrees=180.0)
        translation = [rng.randrange(-(1 << 25), 1 << 25) for _ in range(3)]
        matrix = st.pose_matrix(*quaternion)
        for _ in range(50):
            a_moved, b_moved, l2 = st.moved_endpoints(
                rng.randrange(geometry.ring_count), rng.randrange(geometry.crystals),
                rng.randrange(geometry.ring_count), rng.randrange(geometry.crystals),
                matrix, translation, geometry)
            terms = st.intersect_terms(a_moved, b_moved, l2, 511, geometry)
            assert st.format_faults(terms) == []


@pytest.mark.parametrize("crystals", [1, 7, 1000, 1024])
def test_index_wraps_to_zero(crystals):
    geometry = st.host_reciprocals(st.Geometry(crystals=crystals, phi0=0x9000_0000))
    for index in range(min(crystals, 50)):
        point = st.crystal_position(3, index, geometry)
        assert st.crystal_index(point, geometry) == index
    point = st.crystal_position(3, crystals - 1, geometry)
    assert st.crystal_index(point, geometry) == crystals - 1


# -----------------------------------------------------------------------------
# Unit bench cases
# -----------------------------------------------------------------------------
UNIT_CASES = [p for p in sorted((pathlib.Path(__file__).resolve().parents[2] /
                                 "tests" / "cases").glob("motion_*.json"))
              if "unit" in json.loads(p.read_text())]


def test_unit_cases_exist():
    assert {json.loads(p.read_text())["unit"] for p in UNIT_CASES} == {"intersect", "rebin"}


@pytest.mark.parametrize("path", UNIT_CASES, ids=[p.stem for p in UNIT_CASES])
def test_unit_case_is_written(tmp_path, path):
    """Every unit case is written, with one expected line for each word and
    the same files on every run."""
    desc = json.loads(path.read_text())
    summary = unit_cases.generate(desc, str(tmp_path / "first"))
    unit_cases.generate(desc, str(tmp_path / "second"))
    for name in ("stimulus.txt", "expected.txt", "summary.json"):
        assert ((tmp_path / "first" / name).read_text()
                == (tmp_path / "second" / name).read_text())
    stimulus = (tmp_path / "first" / "stimulus.txt").read_text().splitlines()
    expected = (tmp_path / "first" / "expected.txt").read_text().splitlines()
    fields = {"intersect": (10, 9), "rebin": (11, 3)}[desc["unit"]]
    words = [line.split() for line in stimulus if line.startswith("w ")]
    assert len(words) == len(expected) == summary["words"]
    assert all(len(word) == fields[0] for word in words)
    assert all(len(line.split()) == fields[1] for line in expected)
    assert stimulus[-1] == "e" and stimulus.count("r 1") + stimulus.count("r 3") >= 2


# -----------------------------------------------------------------------------
# The model's whole-event path gives the same bits
# -----------------------------------------------------------------------------
def registers_of(geometry):
    return dict(RADIUS=geometry.radius, FOV_RADIUS=geometry.fov_radius,
                CRYSTALS_PER_RING=geometry.crystals, RING_COUNT=geometry.ring_count,
                RING_PITCH=geometry.ring_pitch, RING_PITCH_RECIP=geometry.ring_pitch_recip,
                PHI0=geometry.phi0, ANGLE_STEP=geometry.angle_step,
                TOF_BIN_WIDTH=geometry.tof_bin_width, TOF_BIN_RECIP=geometry.tof_bin_recip,
                TOF_LIMIT=geometry.tof_limit)


def test_tables_match_event_path():
    assert st.ATAN == list(nm.ATAN) and st.KINV == nm.KINV
    assert st.RCP == list(nm.RCP_SEED)
    assert all(st.RSQ[j] == nm.RSQ_SEED[j] for j in range(32, 128))


@pytest.mark.parametrize("seed", [21, 22, 23, 24])
def test_steps_match_event_path(seed):
    rng = random.Random(seed)
    geometry = st.Geometry() if seed == 21 else unit_cases.random_geometry(rng)
    assert st.from_registers(registers_of(geometry)) == geometry
    count = 400
    for degrees, millimetres in ((0.0, 0.0), (15.0, 30.0), (180.0, 512.0)):
        quaternion, _ = random_pose(rng, degrees)
        translation = [round(rng.uniform(-millimetres, millimetres) * 65536) for _ in range(3)]
        matrix = st.pose_matrix(*quaternion)
        assert [list(row) for row in matrix] == [
            [int(v) for v in row] for row in nm.quaternion_matrix(*quaternion)]
        events = [(rng.randrange(geometry.ring_count), rng.randrange(geometry.crystals),
                   rng.randrange(geometry.ring_count), rng.randrange(geometry.crystals),
                   rng.randrange(-512, 512)) for _ in range(count)]
        columns = [nm.i64([event[k] for event in events]) for k in range(5)]
        whole = nm.correct(registers_of(geometry), matrix, translation, *columns)
        for number, event in enumerate(events):
            a_moved, b_moved, l2 = st.moved_endpoints(*event[:4], matrix, translation,
                                                      geometry)
            terms = st.intersect_terms(a_moved, b_moved, l2, event[4], geometry)
            for name, theirs in (("a", "a"), ("h", "h"), ("c", "c"), ("disc", "disc"),
                                 ("guard", "guard"), ("miss", "miss")):
                assert terms[name] == whole[theirs][number], name
            if terms["miss"]:
                continue
            for name in ("u1", "u2", "v", "length"):
                assert terms[name] == whole[name][number], name
            for name in ("p1", "p2"):
                assert terms[name] == tuple(int(c[number]) for c in whole[name]), name
            assert terms["offset"] * geometry.tof_bin_recip == whole["tof_value"][number]
            result = st.rebin(terms["p1"], terms["p2"], terms["offset"], geometry)
            assert result.drop == (st.DROP_AXIAL if whole["axial"][number] else
                                   st.DROP_TOF if whole["tof_drop"][number] else
                                   st.DROP_NONE)
            assert result[1:] == tuple(int(whole[name][number]) for name in
                                       ("ring_a", "index_a", "ring_b", "index_b", "tof"))
