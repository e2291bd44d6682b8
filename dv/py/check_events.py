#!/usr/bin/env python3
"""Reference model's event processing against a second implementation of the specification."""

import argparse
import ctypes
import math
import sys
import zlib
from collections import Counter
from pathlib import Path

import numpy as np

from model_library import compile_model

ROOT = Path(__file__).resolve().parent.parent.parent

ROWS = 62
MAX_LINKS = 16
FRAME_WORDS = 66
HALO = 92
CAPACITY = {"track": 32, "hadronic": 24, "em": 12, "muon": 4}
KINDS = ["track", "hadronic", "em", "muon"]
KIND_LINKS = {
    0: {"track": [0, 1], "hadronic": [2, 3], "em": [4], "muon": [5]},
    1: {"track": list(range(9)), "hadronic": list(range(9, 13)), "em": [13, 14], "muon": [15]},
}
REGIONS = {0: 3, 1: 9}
SECTOR_CENTRES = [-480, 0, 480]
CHARGED_HADRON, ELECTRON, MUON, NEUTRAL_HADRON, PHOTON = 1, 2, 3, 4, 5

# Register offsets of the shadow configuration
REG_VTX_CUT = 0x01C
REG_VTX_SAT = 0x020
REG_LINK_LIMIT = 0x024
REG_PU_ZCUT = 0x028
REG_NEUTRAL_PT_MIN = 0x02C
REG_DISP_D0 = 0x030
REG_DISP_ZCUT = 0x034
REG_PU_MEDIAN = 0x040
REG_PU_INVRMS = 0x060
REG_RES_THR = 0x100
REG_JET_SEED_PT = 0x080
REG_JET_PT_MIN = 0x084
REG_TAU_SIGNAL_DR2 = 0x088
REG_TAU_PT_MIN = 0x08C
REG_TAU_PI0_PT = 0x090
REG_TAU_ISO = 0x094

# Known model differences, as dicts of field (a prefix of the difference's field), reason and
# applies (a test of the case). None is known.
KNOWN_DIFFERENCES = []

# Cases of the rules that a run must reach, counted by the spec side
COVER_POINTS = [
    "phi wrapped on input", "four copies", "halo eviction", "core truncation", "halo drop",
    "vertex fraction", "vertex window tie", "vertex invalid with tracks", "distance tie",
    "track linked", "muon assigned", "EM assigned", "electron with two EM clusters",
    "negative residual", "residual at or below threshold", "neutral hadron", "photon",
    "track removed by z cut", "weight between 0 and 1", "weight 0 with neighbours",
    "weight saturated", "neighbour at dr2 8402", "neutral below NEUTRAL_PT_MIN",
    "region sort pT tie", "global sort pT tie", "lost word placed", "lost word after a null",
    "jet overflow", "jet below JET_PT_MIN", "rank in two cones", "jet pT tie", "jet pT saturated",
    "MET saturated", "MET zero with candidates", "scalar sum saturated",
    "tau one prong", "tau with a neutral pion", "tau three prongs", "tau isolated",
    "tau not isolated", "tau positive", "tau negative", "tau overflow", "tau pT tie",
    "tau below TAU_PT_MIN", "tau vetoed by a lepton", "more than three prongs",
    "prong charge three", "jet in the signal cone of another", "tau of a jet not sent",
    "d0 -1024", "d0 -1023", "d0 1023", "d0 at DISP_D0", "d0 one above DISP_D0",
    "negative d0 one above DISP_D0", "displaced kept outside PU_ZCUT",
    "displaced removed by DISP_ZCUT", "displaced at a DISP_ZCUT edge", "displaced halo copy",
    "displaced charged hadron", "displaced electron", "displaced muon",
    "displaced track linked", "displaced near a neutral", "displaced with invalid vertex",
    "jet displaced count saturated", "displaced tau prong",
]
COVER = Counter()


def wrap(value):
    return (value + 720) % 1440 - 720


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Constant tables from their formulas

def spec_tables():
    n = 8192.0 + 128.0 * np.arange(64)
    chord = 2.0**27 * (n**-0.5 - (n + 128) ** -0.5) ** 2
    table_t = [int(x) for x in np.floor(2.0**27 / n - chord / 2)]
    table_k = [int(x) for x in np.floor(2.0**27 / n - 2.0**27 / (n + 128) + 0.5)]
    table_g = [int(math.floor(math.log(1 + i / 256) * 2**16 + 0.5)) for i in range(257)]
    table_e = [int(math.floor(math.erf(i / 64 / math.sqrt(2)) * 2**16 + 0.5)) for i in range(257)]
    return table_t, table_k, table_g, table_e


TABLE_T, TABLE_K, TABLE_G, TABLE_E = spec_tables()


# Configuration

class Config:
    def __init__(self):
        self.qual_min = 1
        self.pt_min = 8
        self.vtx_sat = 400
        self.limit_had = 0x1E
        self.limit_em = 0x14
        self.limit_mu = 0x14
        self.zcut = 20
        self.neutral_pt_min = 4
        self.disp_d0 = 1023
        self.disp_zcut = 200
        self.median = [0x40000] * 8
        self.invrms = [0x2000] * 8
        self.res_thr = [16] * 64
        self.jet_seed_pt = 8
        self.jet_pt_min = 60
        self.tau_signal_dr2 = 525
        self.tau_pt_min = 80
        self.tau_pi0_pt = 10
        self.tau_iso = 64

    def registers(self):
        writes = [
            (REG_VTX_CUT, self.qual_min | self.pt_min << 16),
            (REG_VTX_SAT, self.vtx_sat),
            (REG_LINK_LIMIT, self.limit_had | self.limit_em << 8 | self.limit_mu << 16),
            (REG_PU_ZCUT, self.zcut),
            (REG_NEUTRAL_PT_MIN, self.neutral_pt_min),
            (REG_DISP_D0, self.disp_d0),
            (REG_DISP_ZCUT, self.disp_zcut),
        ]
        writes += [(REG_PU_MEDIAN + 4 * i, m & 0xFFFFFF) for i, m in enumerate(self.median)]
        writes += [(REG_PU_INVRMS + 4 * i, v) for i, v in enumerate(self.invrms)]
        writes += [(REG_RES_THR + 4 * i, v) for i, v in enumerate(self.res_thr)]
        writes += [(REG_JET_SEED_PT, self.jet_seed_pt), (REG_JET_PT_MIN, self.jet_pt_min)]
        writes += [(REG_TAU_SIGNAL_DR2, self.tau_signal_dr2), (REG_TAU_PT_MIN, self.tau_pt_min),
                   (REG_TAU_PI0_PT, self.tau_pi0_pt), (REG_TAU_ISO, self.tau_iso)]
        return writes

    def describe(self):
        return (f"QUAL_MIN {self.qual_min} PT_MIN {self.pt_min} VTX_SAT {self.vtx_sat} "
                f"LINK_LIMIT {self.limit_had}/{self.limit_em}/{self.limit_mu} "
                f"PU_ZCUT {self.zcut} NEUTRAL_PT_MIN {self.neutral_pt_min} "
                f"DISP_D0 {self.disp_d0} DISP_ZCUT {self.disp_zcut} "
                f"JET_SEED_PT {self.jet_seed_pt} JET_PT_MIN {self.jet_pt_min} "
                f"TAU_SIGNAL_DR2 {self.tau_signal_dr2} TAU_PT_MIN {self.tau_pt_min} "
                f"TAU_PI0_PT {self.tau_pi0_pt} TAU_ISO {self.tau_iso}")


def random_config(rng):
    config = Config()
    config.qual_min = int(rng.integers(0, 8))
    config.pt_min = int(rng.choice([0, 1, 8, 20, int(rng.integers(0, 200))]))
    config.vtx_sat = int(rng.choice([0, 1, 100, 400, 65535, int(rng.integers(0, 65536))]))
    config.limit_had, config.limit_em, config.limit_mu = (
        int(rng.choice([0, 1, 10, 29, 30, 31, 200, 255, int(rng.integers(0, 256))]))
        for _ in range(3))
    config.zcut = int(rng.choice([0, 1, 20, 100, 1023, int(rng.integers(0, 1024))]))
    config.neutral_pt_min = int(rng.choice([0, 1, 4, 40, int(rng.integers(0, 300))]))
    spread = int(rng.choice([2**16, 2**19, 2**22]))
    config.median = [int(rng.integers(-spread, spread)) for _ in range(8)]
    config.invrms = [int(rng.choice([0, 0x2000, 0xFFFF, int(rng.integers(0, 65536))]))
                     for _ in range(8)]
    if rng.random() < 0.5:
        config.res_thr = [int(rng.integers(0, 200)) for _ in range(64)]
    else:
        config.res_thr = sorted(int(rng.integers(0, 65536) >> int(rng.integers(0, 16)))
                                for _ in range(64))
    config.jet_seed_pt = int(rng.choice([0, 1, 8, 20, 100, 65535, int(rng.integers(0, 300))]))
    config.jet_pt_min = int(rng.choice([0, 1, 60, 200, 65535, int(rng.integers(0, 2000))]))
    config.tau_signal_dr2 = int(rng.choice([0, 1, 100, 400, 525, 2000, 8402, 8403, 8404, 9000,
                                            65535, int(rng.integers(0, 8404))]))
    config.tau_pt_min = int(rng.choice([0, 1, 40, 80, 200, 65535, int(rng.integers(0, 500))]))
    config.tau_pi0_pt = int(rng.choice([0, 1, 10, 30, 65535, int(rng.integers(0, 100))]))
    config.tau_iso = int(rng.choice([0, 1, 64, 256, 1000, 65535, int(rng.integers(0, 512))]))
    return config


# Objects

class Object:
    def __init__(self, row, link, kind, word):
        self.row = row
        self.link = link
        self.position = (row, link)
        self.kind = kind
        self.word = word
        self.pt = (word >> 47) & 0xFFFF
        self.eta = signed(word >> 36, 11)
        phi = signed(word >> 25, 11)
        if phi > 719:
            phi -= 1440
        elif phi < -720:
            phi += 1440
        if phi != signed(word >> 25, 11):
            COVER["phi wrapped on input"] += 1
        self.phi = phi
        if kind == "track":
            self.z0 = signed(word >> 15, 10)
            self.charge = (word >> 14) & 1
            self.quality = (word >> 11) & 7
            self.d0 = signed(word, 11)
        elif kind == "muon":
            self.charge = (word >> 24) & 1
            self.quality = (word >> 20) & 15
        self.core_region = -1
        self.core_slot = -1
        self.displaced = False
        self.halo_copies = 0


def objects_of(payload, large):
    link_kind = {}
    for kind, links in KIND_LINKS[large].items():
        for link in links:
            link_kind[link] = kind
    objects = []
    for row in range(ROWS):
        for link in sorted(link_kind):
            word = int(payload[row * MAX_LINKS + link])
            if word >> 63:
                objects.append(Object(row, link, link_kind[link], word))
    return objects


# Regions

def eta_rows(large, eta, extended):
    """Region rows whose core (or extended) eta range contains eta."""
    if not large:
        return [0]
    if extended:
        bounds = [(None, -23), (-207, 207), (23, None)]
    else:
        bounds = [(None, -115), (-115, 115), (115, None)]
    return [row for row, (low, high) in enumerate(bounds)
            if (low is None or eta >= low) and (high is None or eta < high)]


def phi_sectors(phi, extended):
    reach = 240 + HALO if extended else 240
    return [p for p, centre in enumerate(SECTOR_CENTRES) if -reach <= wrap(phi - centre) < reach]


def regions_of(large, obj):
    """Core region and the regions that take a halo copy."""
    core_rows = eta_rows(large, obj.eta, False)
    core_sectors = phi_sectors(obj.phi, False)
    assert len(core_rows) == 1 and len(core_sectors) == 1
    core = 3 * core_rows[0] + core_sectors[0]
    extended = [3 * row + p for row in eta_rows(large, obj.eta, True)
                for p in phi_sectors(obj.phi, True)]
    if len(extended) == 4:
        COVER["four copies"] += 1
    return core, [region for region in extended if region != core]


class Region:
    def __init__(self, index):
        self.index = index
        self.slots = {kind: [None] * CAPACITY[kind] for kind in KINDS}
        self.core = {kind: [False] * CAPACITY[kind] for kind in KINDS}
        self.truncations = {kind: 0 for kind in KINDS}
        self.halo_drops = {kind: 0 for kind in KINDS}
        self.counts = {kind: [0, 0] for kind in KINDS}

    def store(self, obj, is_core):
        kind = obj.kind
        capacity = CAPACITY[kind]
        nc, nh = self.counts[kind]
        slots = self.slots[kind]
        if is_core:
            if nc + nh < capacity:
                slot = nc
            elif nh > 0:
                slot = capacity - nh
                self.halo_drops[kind] += 1
                COVER["halo eviction"] += 1
                nh -= 1
            else:
                self.truncations[kind] += 1
                COVER["core truncation"] += 1
                return
            slots[slot] = obj
            self.core[kind][slot] = True
            obj.core_region = self.index
            obj.core_slot = slot
            nc += 1
        elif nc + nh < capacity:
            slot = capacity - 1 - nh
            slots[slot] = obj
            self.core[kind][slot] = False
            nh += 1
        else:
            self.halo_drops[kind] += 1
            COVER["halo drop"] += 1
        self.counts[kind] = [nc, nh]

    def stored(self, kind):
        return [(slot, obj, self.core[kind][slot])
                for slot, obj in enumerate(self.slots[kind]) if obj is not None]


def regionize(large, objects):
    regions = [Region(r) for r in range(REGIONS[large])]
    copies = {r: [] for r in range(REGIONS[large])}
    for obj in objects:
        core, halo = regions_of(large, obj)
        copies[core].append((obj, True))
        for region in halo:
            copies[region].append((obj, False))
        obj.halo_copies = len(halo)
    for r, region_copies in copies.items():
        for obj, is_core in region_copies:
            regions[r].store(obj, is_core)
    return regions


# Displaced tracks

def mark_displaced(config, objects):
    """Sets the flag of every track from its d0, whose magnitude is held in 10 bits."""
    for obj in objects:
        if obj.kind != "track":
            continue
        magnitude = min(abs(obj.d0), 1023)
        obj.displaced = magnitude > config.disp_d0
        COVER["d0 -1024"] += int(obj.d0 == -1024)
        COVER["d0 -1023"] += int(obj.d0 == -1023)
        COVER["d0 1023"] += int(obj.d0 == 1023)
        if config.disp_d0 < 1023:
            COVER["d0 at DISP_D0"] += int(magnitude == config.disp_d0)
            COVER["d0 one above DISP_D0"] += int(obj.d0 == config.disp_d0 + 1)
            COVER["negative d0 one above DISP_D0"] += int(obj.d0 == -config.disp_d0 - 1)
        COVER["displaced halo copy"] += int(obj.displaced and obj.halo_copies > 0)


# Vertex

def find_vertex(config, objects):
    hist = [0] * 128
    zsum = [0] * 128
    for obj in objects:
        if obj.kind != "track" or obj.quality < config.qual_min or obj.pt < config.pt_min:
            continue
        weight = min(obj.pt, config.vtx_sat)
        b = (obj.z0 + 512) >> 3
        hist[b] += weight
        zsum[b] += weight * obj.z0
    best = 0
    centre = None
    for b in range(1, 127):
        window = hist[b - 1] + hist[b] + hist[b + 1]
        if window > best:
            best = window
            centre = b
        elif window == best and best > 0:
            COVER["vertex window tie"] += 1
    if centre is None:
        if any(obj.kind == "track" for obj in objects):
            COVER["vertex invalid with tracks"] += 1
        return {"valid": 0, "z": 0, "frac": 0, "sum_w": 0, "sum_z": 0}
    sum_w = sum(hist[centre - 1:centre + 2])
    sum_z = sum(zsum[centre - 1:centre + 2])
    COVER["vertex fraction"] += int(sum_z % sum_w != 0)
    return {"valid": 1, "z": sum_z // sum_w, "frac": int(sum_z % sum_w != 0), "sum_w": sum_w,
            "sum_z": sum_z}


# Linking and candidates

def dr2_of(a, b):
    deta = a.eta - b.eta
    dphi = wrap(a.phi - b.phi)
    return deta * deta + dphi * dphi


def closest(obj, others, limit):
    """Index into others of the smallest dr2 within limit^2, input position on a tie."""
    best = None
    for index, other in enumerate(others):
        distance = dr2_of(obj, other)
        if distance > limit * limit:
            continue
        key = (distance, other.position)
        if best is not None and distance == best[0][0]:
            COVER["distance tie"] += 1
        if best is None or key < best[0]:
            best = (key, index)
    return None if best is None else best[1]


# We compute the weight here too rather than take it from the model, so that its exact integer
# steps are checked. make weights checks the model's terms and its error against erf.
def pu_weight(neighbours, median, invrms):
    """Steps 2 to 6 of the pile-up weighting, from (pT, dr2) pairs."""
    total = 0
    for pt, distance in neighbours:
        p = min(pt, 4095)
        if p == 0:
            continue
        p2 = p * p
        c = p2.bit_length()
        rounded = ((p2 << 14) + (1 << c)) >> (c + 1)
        d = max(distance, 16)
        b = d.bit_length()
        mantissa = d << (14 - b)
        i = (mantissa >> 7) & 63
        g = mantissa & 127
        inverse = TABLE_T[i] - ((TABLE_K[i] * g) >> 7)
        total += ((rounded * inverse) >> 10) << (c - b + 15)
    if total == 0:
        if neighbours:
            COVER["weight 0 with neighbours"] += 1
        return 0
    e = total.bit_length() - 1
    x = (total >> (e - 16)) & 0xFFFF if e >= 16 else (total << (16 - e)) & 0xFFFF
    i, g = x >> 8, x & 255
    alpha = (e - 31) * 45426 + TABLE_G[i] + (((TABLE_G[i + 1] - TABLE_G[i]) * g) >> 8)
    deviation = alpha - median
    if deviation <= 0:
        if neighbours:
            COVER["weight 0 with neighbours"] += 1
        return 0
    t = deviation * invrms
    ti, tf = t >> 24, (t >> 16) & 255
    if ti >= 256:
        COVER["weight saturated"] += 1
        return 256
    q = TABLE_E[ti] + (((TABLE_E[ti + 1] - TABLE_E[ti]) * tf) >> 8)
    COVER["weight between 0 and 1"] += int(0 < (q + 128) >> 8 < 256)
    return (q + 128) >> 8


class Candidate:
    def __init__(self, pt, eta, phi, identity, z0, weight, charge, index, displaced=False):
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.identity = identity
        self.z0 = z0
        self.weight = weight
        self.charge = charge
        self.index = index
        self.displaced = displaced

    def word(self):
        return (1 << 63 | self.pt << 47 | (self.eta & 0x7FF) << 36 | (self.phi & 0x7FF) << 25
                | self.identity << 22 | (self.z0 & 0x3FF) << 12 | self.weight << 3
                | self.charge << 2 | int(self.displaced) << 1)


def process_region(config, vertex, region):
    limit_had = min(config.limit_had, 30)
    limit_em = min(config.limit_em, 30)
    limit_mu = min(config.limit_mu, 30)
    tracks = region.stored("track")
    hadronic = region.stored("hadronic")
    ems = region.stored("em")
    muons = region.stored("muon")
    track_objects = [obj for _, obj, _ in tracks]
    hadronic_objects = [obj for _, obj, _ in hadronic]

    # Track to cluster links, then muon and EM assignment
    cluster_link = [closest(obj, hadronic_objects, limit_had) for obj in track_objects]
    muon_track = [closest(obj, track_objects, limit_mu) for _, obj, _ in muons]
    em_track = [closest(obj, track_objects, limit_em) for _, obj, _ in ems]
    COVER["track linked"] += sum(link is not None for link in cluster_link)
    COVER["displaced track linked"] += sum(link is not None and obj.displaced
                                           for obj, link in zip(track_objects, cluster_link))
    COVER["muon assigned"] += sum(link is not None for link in muon_track)
    COVER["EM assigned"] += sum(link is not None for link in em_track)

    # Track identities and absorbed EM clusters
    identity = []
    absorbed = set()
    for t, track in enumerate(track_objects):
        if t in muon_track:
            identity.append(MUON)
            continue
        assigned = [e for e, target in enumerate(em_track) if target == t]
        if not assigned:
            identity.append(CHARGED_HADRON)
            continue
        identity.append(ELECTRON)
        COVER["electron with two EM clusters"] += int(len(assigned) > 1)
        absorbed.add(min(assigned, key=lambda e: (dr2_of(ems[e][1], track), ems[e][1].position)))

    # Residuals of the hadronic clusters
    clusters = {}
    for h, (slot, cluster, is_core) in enumerate(hadronic):
        charged_sum = sum(track_objects[t].pt for t in range(len(track_objects))
                          if cluster_link[t] == h and identity[t] == CHARGED_HADRON)
        residual = cluster.pt - charged_sum
        j = min(charged_sum >> 6, 63)
        neutral = residual if residual > config.res_thr[j] else 0
        COVER["negative residual"] += int(residual < 0)
        COVER["residual at or below threshold"] += int(0 <= residual <= config.res_thr[j])
        clusters[slot] = {"kind": 1 if is_core else 2, "et": cluster.pt,
                          "charged": cluster.pt - neutral, "neutral": neutral}

    # Pile-up selection of tracks, each with the window of its kind
    def inside(obj, zcut):
        return vertex["z"] + vertex["frac"] - zcut <= obj.z0 <= vertex["z"] + zcut

    if vertex["valid"]:
        kept = [inside(obj, config.disp_zcut if obj.displaced else config.zcut)
                for obj in track_objects]
    else:
        kept = [False] * len(track_objects)
        COVER["displaced with invalid vertex"] += sum(obj.displaced for obj in track_objects)
    kept_tracks = [obj for obj, keep in zip(track_objects, kept) if keep and not obj.displaced]
    if vertex["valid"]:
        COVER["track removed by z cut"] += kept.count(False)
        for obj, keep in zip(track_objects, kept):
            if not obj.displaced:
                continue
            COVER["displaced kept outside PU_ZCUT"] += int(keep and not inside(obj, config.zcut))
            COVER["displaced removed by DISP_ZCUT"] += int(not keep)
            low = vertex["z"] + vertex["frac"] - config.disp_zcut
            high = vertex["z"] + config.disp_zcut
            COVER["displaced at a DISP_ZCUT edge"] += int(obj.z0 in (low - 1, low, high, high + 1))
    displaced_kept = [obj for obj, keep in zip(track_objects, kept) if keep and obj.displaced]

    def neutral_weight(obj):
        if not vertex["valid"]:
            return 256
        neighbours = []
        for track in kept_tracks:
            deta = track.eta - obj.eta
            dphi = wrap(track.phi - obj.phi)
            distance = deta * deta + dphi * dphi
            if abs(deta) <= 91 and abs(dphi) <= 91 and distance <= 8403:
                neighbours.append((track.pt, distance))
                COVER["neighbour at dr2 8402"] += int(distance == 8402)
        COVER["displaced near a neutral"] += sum(
            abs(t.eta - obj.eta) <= 91 and abs(wrap(t.phi - obj.phi)) <= 91
            and dr2_of(t, obj) <= 8403 for t in displaced_kept)
        eta_bin = min(abs(obj.eta) >> 7, 7)
        return pu_weight(neighbours, config.median[eta_bin], config.invrms[eta_bin])

    candidates = []
    for t, (slot, track, is_core) in enumerate(tracks):
        if is_core and kept[t]:
            candidates.append(Candidate(track.pt, track.eta, track.phi, identity[t], track.z0,
                                        256, track.charge, slot, track.displaced))
            if track.displaced:
                COVER[{CHARGED_HADRON: "displaced charged hadron", ELECTRON: "displaced electron",
                       MUON: "displaced muon"}[identity[t]]] += 1
    neutrals = []
    for slot, cluster, is_core in hadronic:
        if is_core and clusters[slot]["neutral"]:
            neutrals.append((clusters[slot]["neutral"], cluster, NEUTRAL_HADRON, 32 + slot))
    for e, (slot, em, is_core) in enumerate(ems):
        if is_core and e not in absorbed:
            neutrals.append((em.pt, em, PHOTON, 56 + slot))
    for pt, obj, kind, index in neutrals:
        COVER["neutral hadron" if kind == NEUTRAL_HADRON else "photon"] += 1
        weight = neutral_weight(obj)
        weighted = (pt * weight) >> 8
        if weighted == 0 or weighted < config.neutral_pt_min:
            COVER["neutral below NEUTRAL_PT_MIN"] += int(weighted > 0)
            continue
        candidates.append(Candidate(weighted, obj.eta, obj.phi, kind, 0, weight, 0, index))

    candidates.sort(key=lambda c: (-c.pt, c.index))
    COVER["region sort pT tie"] += sum(a.pt == b.pt for a, b in zip(candidates, candidates[1:]))
    return candidates[:32], clusters


# Global sort and output frame

def global_sort(ranked, lost=None):
    """Output rank words from each region's ranks, with lost ranks sorted as the spec says."""
    entries = []
    for region, ranks in enumerate(ranked):
        mask = lost[region] if lost else 0
        above = 65535
        above_null = False
        for rank in range(32):
            candidate = ranks[rank] if rank < len(ranks) else None
            if mask >> rank & 1:
                if above_null:
                    COVER["lost word after a null"] += 1
                    continue
                entries.append((above, region, rank, 0))
            elif candidate is None:
                above_null = True
            else:
                entries.append((candidate.pt, region, rank, candidate.word()))
                above = candidate.pt
                above_null = False
    entries.sort(key=lambda e: (-e[0], e[1], e[2]))
    words = [e[3] for e in entries[:128]]
    COVER["global sort pT tie"] += sum(a[0] == b[0] and a[1] != b[1]
                                       for a, b in zip(entries[:128], entries[1:128]))
    if lost:
        COVER["lost word placed"] += sum(1 for e in entries[:128] if e[3] == 0)
    return words + [0] * (128 - len(words))


def crc32(words):
    return zlib.crc32(b"".join(int(w).to_bytes(8, "little") for w in words))


def frame_words(vertex, error, output_ranks, tag):
    vertex_word = 0
    if vertex["valid"]:
        vertex_word = (1 << 63 | (vertex["z"] & 0x3FF) << 53 | vertex["frac"] << 52
                       | vertex["sum_w"] & 0xFFFFFFF)
    words = []
    for link, first in enumerate([vertex_word, error]):
        body = [first] + output_ranks[link::2]
        trailer = (crc32(body) << 32 | (tag[3] & 1) << 31 | (tag[0] & 0x3FF) << 20
                   | (tag[1] & 0xFFF) << 8 | (tag[2] & 0xFF))
        words += body + [trailer]
    return words


# Event objects

QUARTER_WAVE = [int(math.floor(65536 * math.sin(i * math.pi / 720) + 0.5)) for i in range(361)]
CORDIC_ANGLES = [11796480, 6963869, 3679517, 1867780, 937515, 469214, 234664, 117339, 58671,
                 29335, 14668, 7334, 3667, 1833, 917, 458]
MAX_JETS = 16
MAX_TAUS = 8


def cosine_sine(phi):
    quadrant, r = divmod(phi % 1440, 360)
    near, far = QUARTER_WAVE[r], QUARTER_WAVE[360 - r]
    return [(far, near), (-near, far), (-far, -near), (near, -far)][quadrant]


def missing_et(candidates):
    """(magnitude, direction, SS) by the fixed-point steps, candidates as (pT, eta, phi, ...)."""
    sum_x = sum_y = 0
    for pt, _, phi, *_ in candidates:
        cosine, sine = cosine_sine(phi)
        sum_x += pt * cosine
        sum_y += pt * sine
    scalar = sum(candidate[0] for candidate in candidates)
    x, y = (-sum_x) >> 8, (-sum_y) >> 8
    if x == 0 and y == 0:
        COVER["MET zero with candidates"] += int(bool(candidates))
        return 0, 0, scalar
    offset = 0
    if x < 0:
        x, y, offset = -x, -y, 720
    z = 0
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    magnitude = 65535 if x >= 1 << 25 else min((x * 39797 + (1 << 23)) >> 24, 65535)
    COVER["MET saturated"] += int(magnitude == 65535)
    return magnitude, wrap(((z + (1 << 15)) >> 16) + offset), scalar


def in_cone(candidate, seed):
    deta = candidate[1] - seed[1]
    dphi = wrap(candidate[2] - seed[2])
    return abs(deta) <= 91 and abs(dphi) <= 91 and deta * deta + dphi * dphi <= 8403


def distance(a, b):
    deta = a[1] - b[1]
    dphi = wrap(a[2] - b[2])
    return deta * deta + dphi * dphi


def find_jets(candidates, seed_pt):
    """Jets in creation order as dicts, and the overflow flag. None marks a null rank."""
    jets = []
    overflow = False
    for candidate in candidates:
        if candidate is None:
            continue
        cones = [jet for jet in jets if in_cone(candidate, jet["seed"])]
        COVER["rank in two cones"] += int(len(cones) > 1)
        if cones:
            jet = cones[0]
        elif candidate[0] >= seed_pt and len(jets) < MAX_JETS:
            jet = {"seed": candidate, "pt": 0, "count": 0, "order": len(jets), "members": []}
            jets.append(jet)
        else:
            overflow |= candidate[0] >= seed_pt
            continue
        COVER["jet pT saturated"] += int(jet["pt"] + candidate[0] > 65535)
        jet["pt"] = min(jet["pt"] + candidate[0], 65535)
        jet["count"] += 1
        jet["members"].append(candidate)
    for jet in jets:
        displaced = sum(member[5] for member in jet["members"])
        COVER["jet displaced count saturated"] += int(displaced > 15)
        jet["displaced"] = min(displaced, 15)
    COVER["jet overflow"] += int(overflow)
    return jets, overflow


def iterative_jets(candidates, seed_pt):
    """Jets of the iterative algorithm: the highest remaining candidate seeds a jet and claims
    every remaining candidate in its cone, up to 16 jets."""
    remaining = [(rank, c) for rank, c in enumerate(candidates) if c is not None]
    jets = []
    while remaining and len(jets) < MAX_JETS:
        _, seed = max(remaining, key=lambda entry: (entry[1][0], -entry[0]))
        if seed[0] < seed_pt:
            break
        claimed = [c for _, c in remaining if in_cone(c, seed)]
        remaining = [(rank, c) for rank, c in remaining if not in_cone(c, seed)]
        jets.append({"seed": seed, "pt": min(sum(c[0] for c in claimed), 65535),
                     "count": len(claimed), "displaced": min(sum(c[5] for c in claimed), 15)})
    overflow = len(jets) == MAX_JETS and any(c[0] >= seed_pt for _, c in remaining)
    return jets, overflow


JET_ALGORITHMS = Counter()


def compare_jet_algorithms(candidates, seed_pt, jets, overflow):
    iterative, iterative_overflow = iterative_jets(candidates, seed_pt)
    one_pass = [{"seed": j["seed"], "pt": j["pt"], "count": j["count"],
                 "displaced": j["displaced"]} for j in jets]
    JET_ALGORITHMS["compared"] += 1
    JET_ALGORITHMS["with jets"] += int(bool(jets))
    if one_pass != iterative or overflow != iterative_overflow:
        JET_ALGORITHMS["differ"] += 1


def tau_of(jet, config):
    """Signal-cone sums of a jet and the tau rules applied to them."""
    cone = min(config.tau_signal_dr2, 8403)
    seed = jet["seed"]
    signal = [c for c in jet["members"] if distance(c, seed) <= cone]
    prongs = [c for c in signal if c[3] == CHARGED_HADRON]
    COVER["displaced tau prong"] += sum(c[5] for c in prongs)
    charge = sum(1 if c[4] else -1 for c in prongs)
    charged_pt = min(sum(c[0] for c in prongs), 65535)
    photon_pt = min(sum(c[0] for c in signal if c[3] == PHOTON), 65535)
    lepton = any(c[3] in (ELECTRON, MUON) for c in signal)
    pt = min(charged_pt + photon_pt, 65535)
    isolation = jet["pt"] - pt
    assert isolation >= 0
    prong_ok = len(prongs) in (1, 3) and charge in (1, -1)
    if len(prongs) == 3:
        mode = 2
    else:
        mode = 1 if photon_pt >= config.tau_pi0_pt else 0
    return {
        "jet": jet, "signal": signal, "prongs": len(prongs), "charge": charge,
        "charged_pt": charged_pt, "photon_pt": photon_pt, "lepton": lepton, "pt": pt,
        "isolation": isolation, "mode": mode, "positive": int(charge == 1),
        "isolated": int(256 * isolation <= config.tau_iso * pt),
        "is_tau": prong_ok and not lepton and pt >= config.tau_pt_min,
        "near_miss": prong_ok and not lepton and pt < config.tau_pt_min,
    }


TAUS = Counter()


def event_objects(output_ranks, config):
    """MET, jets and taus of 128 output rank words, before they are packed into words."""
    candidates = []
    for word in output_ranks:
        if word >> 63:
            candidates.append((word >> 47 & 0xFFFF, signed(word >> 36, 11), signed(word >> 25, 11),
                               word >> 22 & 7, word >> 2 & 1, word >> 1 & 1))
        else:
            candidates.append(None)
    valid = [c for c in candidates if c is not None]
    magnitude, direction, scalar = missing_et(valid)
    COVER["scalar sum saturated"] += int(scalar > 1048575)
    jets, overflow = find_jets(candidates, config.jet_seed_pt)
    compare_jet_algorithms(candidates, config.jet_seed_pt, jets, overflow)
    sent = sorted((jet for jet in jets if jet["pt"] >= config.jet_pt_min),
                  key=lambda jet: (-jet["pt"], jet["order"]))
    COVER["jet below JET_PT_MIN"] += len(jets) - len(sent)
    COVER["jet pT tie"] += sum(a["pt"] == b["pt"] for a, b in zip(sent, sent[1:]))

    # Taus of every jet, sent or not
    for jet in jets:
        jet["tau"] = tau_of(jet, config)
    taus = sorted((jet["tau"] for jet in jets if jet["tau"]["is_tau"]),
                  key=lambda tau: (-tau["pt"], tau["jet"]["order"]))
    tau_overflow = len(taus) > MAX_TAUS
    count_taus(jets, taus, sent, tau_overflow, config)
    return {"met": (magnitude, direction, scalar), "jets": jets, "jet_overflow": overflow,
            "sent": sent, "taus": taus[:MAX_TAUS], "all_taus": taus,
            "tau_overflow": tau_overflow}


def count_taus(jets, taus, sent, tau_overflow, config):
    cone = min(config.tau_signal_dr2, 8403)
    TAUS["frames"] += 1
    TAUS["frames with taus"] += int(bool(taus))
    TAUS["overflow"] += int(tau_overflow)
    for tau in taus:
        TAUS[f"mode {tau['mode']}"] += 1
        COVER[["tau one prong", "tau with a neutral pion", "tau three prongs"][tau["mode"]]] += 1
        COVER["tau isolated" if tau["isolated"] else "tau not isolated"] += 1
        COVER["tau positive" if tau["positive"] else "tau negative"] += 1
        COVER["tau of a jet not sent"] += int(tau["jet"] not in sent)
    COVER["tau overflow"] += int(tau_overflow)
    COVER["tau pT tie"] += sum(a["pt"] == b["pt"] for a, b in zip(taus, taus[1:]))
    for jet in jets:
        tau = jet["tau"]
        COVER["tau below TAU_PT_MIN"] += int(tau["near_miss"])
        COVER["tau vetoed by a lepton"] += int(tau["lepton"] and tau["prongs"] in (1, 3)
                                               and tau["charge"] in (1, -1))
        COVER["more than three prongs"] += int(tau["prongs"] > 3)
        COVER["prong charge three"] += int(tau["prongs"] == 3 and abs(tau["charge"]) == 3)
        for other in jets:
            if other is not jet:
                COVER["jet in the signal cone of another"] += sum(
                    distance(c, other["seed"]) <= cone for c in jet["members"])


def objects_frame(output_ranks, config, tag, late=(0, 0), objects=None):
    """The 66 words of the objects link."""
    if objects is None:
        objects = event_objects(output_ranks, config)
    magnitude, direction, scalar = objects["met"]
    sent = objects["sent"]
    taus = objects["taus"]
    words = [0] * FRAME_WORDS
    words[0] = magnitude << 48 | (direction & 0x7FF) << 37 | min(scalar, 1048575)
    words[1] = (sum(jet["pt"] for jet in sent) << 44 | len(sent) << 39 | len(taus) << 35
                | int(objects["jet_overflow"]) << 34 | int(objects["tau_overflow"]) << 33)
    for j, jet in enumerate(sent):
        _, eta, phi, *_ = jet["seed"]
        words[2 + j] = (1 << 63 | jet["pt"] << 47 | (eta & 0x7FF) << 36 | (phi & 0x7FF) << 25
                        | jet["count"] << 17 | jet["displaced"] << 13)
    for t, tau in enumerate(taus):
        _, eta, phi, *_ = tau["jet"]["seed"]
        words[18 + t] = (1 << 63 | tau["pt"] << 47 | (eta & 0x7FF) << 36 | (phi & 0x7FF) << 25
                         | tau["mode"] << 23 | tau["positive"] << 22 | tau["isolated"] << 21
                         | tau["isolation"] << 5)
    words[65] = (crc32(words[:65]) << 32 | (tag[3] & 1) << 31 | late[0] << 30 | late[1] << 29
                 | (tag[0] & 0x3FF) << 19 | (tag[1] & 0xFFF) << 7 | (tag[2] & 0x7F))
    return words


def spec_event(large, config, payload, error, tag):
    objects = objects_of(payload, large)
    regions = regionize(large, objects)
    mark_displaced(config, objects)
    vertex = find_vertex(config, objects)
    ranked = []
    clusters = []
    overflow = 0
    for region in regions:
        ranks, region_clusters = process_region(config, vertex, region)
        ranked.append(ranks)
        clusters.append(region_clusters)
        if any(region.truncations[k] or region.halo_drops[k] for k in KINDS):
            overflow |= 1 << (48 + region.index)
    output_ranks = global_sort(ranked)
    found = event_objects(output_ranks, config)
    return {
        "objects": objects,
        "regions": regions,
        "vertex": vertex,
        "ranked": ranked,
        "clusters": clusters,
        "words": frame_words(vertex, error | overflow, output_ranks, tag),
        "output_ranks": output_ranks,
        "event_objects": found,
        "object_words": objects_frame(output_ranks, config, tag, objects=found),
    }


# Model access

U64P = np.ctypeslib.ndpointer(np.uint64, flags="C_CONTIGUOUS")
U32P = np.ctypeslib.ndpointer(np.uint32, flags="C_CONTIGUOUS")
INTP = ctypes.POINTER(ctypes.c_int)
UINTP = ctypes.POINTER(ctypes.c_uint)
ULLP = ctypes.POINTER(ctypes.c_ulonglong)
LLP = ctypes.POINTER(ctypes.c_longlong)


def build_library(build_dir, model_dir):
    lib = compile_model(build_dir, "libbpf_check_events.so", [ROOT / "dv" / "gen" / "bpf_gen.c"],
                        model_dir)
    signatures = {
        "bpf_model_init": (None, [ctypes.c_int]),
        "bpf_model_apb_write": (ctypes.c_int, [ctypes.c_uint, ctypes.c_uint]),
        "bpf_model_event_direct": (None, [U64P, ctypes.c_ulonglong, U32P, U64P]),
        "bpf_model_event_lost": (None, [U32P, U64P]),
        "bpf_model_event_objects": (None, [U64P]),
        "bpf_model_event_region": (None, [ctypes.c_int, U32P, U32P]),
        "bpf_model_event_ranked": (ctypes.c_int, [ctypes.c_int]),
        "bpf_model_event_cluster": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, UINTP, UINTP,
                                                   UINTP]),
        "bpf_model_event_vertex": (None, [INTP, INTP, INTP, LLP, LLP]),
        "bpf_model_event_object_count": (ctypes.c_int, []),
        "bpf_model_event_object": (None, [ctypes.c_int, INTP, INTP, ULLP, INTP, INTP]),
        "bpf_model_table": (ctypes.c_uint, [ctypes.c_int, ctypes.c_int]),
        "bpf_model_clock": (None, [ctypes.c_int, ctypes.c_int, ctypes.c_uint, ctypes.c_uint,
                                   ctypes.c_uint, U64P]),
        "bpf_model_event_ready": (ctypes.c_int, []),
        "bpf_model_pop_event": (ctypes.c_int, [ULLP, U64P, U32P]),
        "bpf_model_mem_flip": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                              ctypes.c_int, ctypes.c_ulonglong]),
        "bpf_model_apb_read": (ctypes.c_uint, [ctypes.c_uint, INTP]),
        "bpf_model_commit_complete": (ctypes.c_int, []),
        "bpf_model_ambiguity_count": (ctypes.c_int, []),
        "bpf_model_objects_from_ranks": (None, [U64P] + [ctypes.c_uint] * 6 + [U64P]),
        "bpf_gen_init": (None, [ctypes.c_int, ctypes.c_int]),
        "bpf_gen_set": (None, [ctypes.c_char_p, ctypes.c_int]),
        "bpf_gen_event": (ctypes.c_int, [ctypes.c_int, U64P]),
    }
    for name, (result, arguments) in signatures.items():
        function = getattr(lib, name)
        function.restype = result
        function.argtypes = arguments
    return lib


def model_event(lib, large, payload, error, tag):
    words = np.zeros(2 * FRAME_WORDS, dtype=np.uint64)
    lib.bpf_model_event_direct(payload, error, np.array(tag, dtype=np.uint32), words)
    object_words = np.zeros(FRAME_WORDS, dtype=np.uint64)
    lib.bpf_model_event_objects(object_words)
    result = {"words": [int(w) for w in words], "objects": [], "regions": [], "ranked": [],
              "clusters": [], "object_words": [int(w) for w in object_words]}
    row, link, region, slot = (ctypes.c_int() for _ in range(4))
    word = ctypes.c_ulonglong()
    for i in range(lib.bpf_model_event_object_count()):
        lib.bpf_model_event_object(i, ctypes.byref(row), ctypes.byref(link), ctypes.byref(word),
                                   ctypes.byref(region), ctypes.byref(slot))
        result["objects"].append((row.value, link.value, word.value, region.value, slot.value))
    et, charged, neutral = (ctypes.c_uint() for _ in range(3))
    for r in range(REGIONS[large]):
        counts = np.zeros(8, dtype=np.uint32)
        stored = np.zeros(4, dtype=np.uint32)
        lib.bpf_model_event_region(r, counts, stored)
        result["regions"].append((list(map(int, counts)), list(map(int, stored))))
        result["ranked"].append(lib.bpf_model_event_ranked(r))
        region_clusters = {}
        for h in range(CAPACITY["hadronic"]):
            kind = lib.bpf_model_event_cluster(r, h, ctypes.byref(et), ctypes.byref(charged),
                                               ctypes.byref(neutral))
            if kind:
                region_clusters[h] = {"kind": kind, "et": et.value, "charged": charged.value,
                                      "neutral": neutral.value}
        result["clusters"].append(region_clusters)
    valid, z, frac = (ctypes.c_int() for _ in range(3))
    sum_w, sum_z = ctypes.c_longlong(), ctypes.c_longlong()
    lib.bpf_model_event_vertex(ctypes.byref(valid), ctypes.byref(z), ctypes.byref(frac),
                               ctypes.byref(sum_w), ctypes.byref(sum_z))
    result["vertex"] = {"valid": valid.value, "z": z.value, "frac": frac.value,
                        "sum_w": sum_w.value, "sum_z": sum_z.value}
    return result


def model_lost(lib, large, lost):
    words = np.zeros(2 * FRAME_WORDS, dtype=np.uint64)
    lib.bpf_model_event_lost(np.array(lost[:REGIONS[large]], dtype=np.uint32), words)
    object_words = np.zeros(FRAME_WORDS, dtype=np.uint64)
    lib.bpf_model_event_objects(object_words)
    return [int(w) for w in words], [int(w) for w in object_words]


OBJECT_WORDS = 26


def model_objects(lib, ranks, config):
    words = np.zeros(OBJECT_WORDS, dtype=np.uint64)
    lib.bpf_model_objects_from_ranks(np.array(ranks, dtype=np.uint64), config.jet_seed_pt,
                                     config.jet_pt_min, config.tau_signal_dr2, config.tau_pt_min,
                                     config.tau_pi0_pt, config.tau_iso, words)
    return [int(w) for w in words]


def apply_config(lib, config):
    for address, value in config.registers():
        if lib.bpf_model_apb_write(address, value):
            raise RuntimeError(f"shadow write 0x{address:03x} completed with PSLVERR")


# Comparison

def word_field(index):
    link, word = divmod(index, FRAME_WORDS)
    if word == 0:
        return f"link {link} word 0 ({'vertex' if link == 0 else 'error'})"
    if word == FRAME_WORDS - 1:
        return f"link {link} trailer"
    return f"output rank {2 * (word - 1) + link}"


def compare(large, spec, model):
    """(field, expected by the spec, model) for every difference."""
    differences = []
    spec_objects = [(o.row, o.link, o.word, o.core_region, o.core_slot) for o in spec["objects"]]
    if len(spec_objects) != len(model["objects"]):
        differences.append(("object count", len(spec_objects), len(model["objects"])))
    for expected, got in zip(spec_objects, model["objects"]):
        if expected != got:
            differences.append((f"object row {expected[0]} link {expected[1]} (region, slot)",
                                expected[3:], got[3:]))
            break
    for r, region in enumerate(spec["regions"]):
        counts = []
        for kind in KINDS:
            counts += [region.truncations[kind], region.halo_drops[kind]]
        stored = [sum(region.counts[kind]) for kind in KINDS]
        got_counts, got_stored = model["regions"][r]
        if counts != got_counts:
            differences.append((f"region {r} truncations and halo drops", counts, got_counts))
        if stored != got_stored:
            differences.append((f"region {r} stored objects", stored, got_stored))
        if len(spec["ranked"][r]) != model["ranked"][r]:
            differences.append((f"region {r} ranked count", len(spec["ranked"][r]),
                                model["ranked"][r]))
        for slot in sorted(set(spec["clusters"][r]) | set(model["clusters"][r])):
            expected = spec["clusters"][r].get(slot)
            got = model["clusters"][r].get(slot)
            if expected != got:
                differences.append((f"region {r} hadronic slot {slot}", expected, got))
    if spec["vertex"] != model["vertex"]:
        differences.append(("vertex", spec["vertex"], model["vertex"]))
    for index, (expected, got) in enumerate(zip(spec["words"], model["words"])):
        if expected != got:
            differences.append((word_field(index), f"0x{expected:016x}", f"0x{got:016x}"))
    differences += compare_objects("", spec["object_words"], model["object_words"])
    return differences


# Fields of the objects words as (name, low bit, width)
MET_FIELDS = [("MET", 48, 16), ("MET direction", 37, 11), ("reserved", 20, 17),
              ("scalar sum", 0, 20)]
COUNT_FIELDS = [("HT", 44, 20), ("jets sent", 39, 5), ("taus sent", 35, 4),
                ("jet overflow", 34, 1), ("tau overflow", 33, 1), ("reserved", 0, 33)]
JET_FIELDS = [("valid", 63, 1), ("pT", 47, 16), ("eta", 36, 11), ("phi", 25, 11),
              ("count", 17, 8), ("displaced count", 13, 4), ("reserved", 0, 13)]
TAU_FIELDS = [("valid", 63, 1), ("tau pT", 47, 16), ("eta", 36, 11), ("phi", 25, 11),
              ("decay mode", 23, 2), ("charge", 22, 1), ("isolation bit", 21, 1),
              ("isolation", 5, 16), ("reserved", 0, 5)]
TRAILER_FIELDS = [("CRC", 32, 32), ("epoch", 31, 1), ("late errors", 29, 2), ("slot", 19, 10),
                  ("crossing", 7, 12), ("orbit", 0, 7)]


def objects_field(index, expected, got):
    """Name of objects word index and of its fields that differ."""
    if index == 0:
        name, fields = "MET word", MET_FIELDS
    elif index == 1:
        name, fields = "count word", COUNT_FIELDS
    elif index < 18:
        name, fields = f"jet {index - 2}", JET_FIELDS
    elif index < 26:
        name, fields = f"tau {index - 18}", TAU_FIELDS
    elif index == FRAME_WORDS - 1:
        name, fields = "trailer", TRAILER_FIELDS
    else:
        name, fields = "null word", [("any bit", 0, 64)]
    differing = [field for field, low, width in fields
                 if (expected ^ got) >> low & ((1 << width) - 1)]
    return f"objects word {index} ({name}: {', '.join(differing)})"


def compare_objects(prefix, expected_words, model_words):
    differences = []
    for index, (expected, got) in enumerate(zip(expected_words, model_words)):
        if expected != got:
            differences.append((prefix + objects_field(index, expected, got),
                                f"0x{expected:016x}", f"0x{got:016x}"))
    return differences


def compare_lost(spec_ranks, model_words):
    differences = []
    for rank in range(128):
        index = (rank % 2) * FRAME_WORDS + 1 + rank // 2
        if spec_ranks[rank] != model_words[index]:
            differences.append((f"lost ranks, output rank {rank}", f"0x{spec_ranks[rank]:016x}",
                                f"0x{model_words[index]:016x}"))
    return differences


# Events

GEN_MODES = 13
ETA_EDGES = [-1024, -208, -207, -206, -116, -115, -114, -24, -23, -22, 0, 22, 23, 24, 114, 115,
             116, 206, 207, 208, 1023]
PHI_EDGES = sorted({centre + offset for centre in SECTOR_CENTRES
                    for offset in (-333, -332, -331, -241, -240, -239, 239, 240, 241, 331, 332,
                                   333)} | {-1024, -721, -720, -719, 0, 718, 719, 720, 1023})
PT_TIES = [0, 1, 8, 16, 100, 100, 100, 4095, 4096, 65535]


def pick(rng, values):
    return int(values[int(rng.integers(0, len(values)))])


def edge_word(rng, kind, anchor, vertex_z):
    """One object with fields biased to edges, ties and to a nearby anchor."""
    if anchor is not None and rng.random() < 0.6:
        # Offsets near the link limits and on equal distances
        eta = anchor[0] + pick(rng, [0, 3, -3, 4, 5, 10, 20, 21, 29, 30, 31, -30, 65, 91, -92])
        phi = anchor[1] + pick(rng, [0, 4, -4, 3, 5, -10, 11, 20, -21, 29, 30, -31, 64, 91, -92])
    else:
        eta = pick(rng, ETA_EDGES) if rng.random() < 0.5 else int(rng.integers(-1024, 1024))
        phi = pick(rng, PHI_EDGES) if rng.random() < 0.5 else int(rng.integers(-1024, 1024))
    eta = max(-1024, min(1023, eta))
    phi = wrap(phi) if not -1024 <= phi <= 1023 else phi
    if rng.random() < 0.5:
        pt = pick(rng, PT_TIES)
    else:
        pt = min(int(rng.exponential(40)), 65535)
    word = 1 << 63 | pt << 47 | (eta & 0x7FF) << 36 | (phi & 0x7FF) << 25
    noise = rng.random() < 0.2
    if kind == "track":
        if rng.random() < 0.6:
            z0 = vertex_z + int(rng.integers(-25, 26))
        else:
            z0 = pick(rng, [-512, 511, -505, 504]) if rng.random() < 0.3 else int(
                rng.integers(-512, 512))
        z0 = max(-512, min(511, z0))
        word |= (z0 & 0x3FF) << 15 | int(rng.integers(0, 2)) << 14 | int(rng.integers(0, 8)) << 11
        if noise:
            word |= int(rng.integers(0, 1 << 11))
    elif kind == "muon":
        word |= int(rng.integers(0, 2)) << 24 | int(rng.integers(0, 16)) << 20
        if noise:
            word |= int(rng.integers(0, 1 << 20))
    elif noise:
        word |= int(rng.integers(0, 1 << 25))
    return word, (eta, wrap(phi))


def edge_event(rng, large, full_region=None):
    """Own random event in the object formats. With full_region, objects crowd one region."""
    payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
    vertex_z = int(rng.integers(-500, 500))
    anchors = []
    density = float(rng.choice([0.05, 0.2, 0.5, 1.0]))
    for kind, links in KIND_LINKS[large].items():
        for link in links:
            for row in range(ROWS):
                if rng.random() >= density:
                    if rng.random() < 0.05:
                        payload[row * MAX_LINKS + link] = int(rng.integers(0, 1 << 63))
                    continue
                anchor = anchors[int(rng.integers(0, len(anchors)))] if anchors else None
                if full_region is not None and rng.random() < 0.8:
                    sector = full_region % 3
                    eta_row = full_region // 3
                    eta_centre = [-300, 0, 300][eta_row] if large else int(rng.integers(-900, 900))
                    anchor = (eta_centre + int(rng.integers(-110, 110)),
                              SECTOR_CENTRES[sector] + int(rng.integers(-330, 330)))
                word, position = edge_word(rng, kind, anchor, vertex_z)
                payload[row * MAX_LINKS + link] = word
                if len(anchors) < 40 and rng.random() < 0.3:
                    anchors.append(position)

    # Words on links that the build does not have must be ignored
    if not large and rng.random() < 0.3:
        for link in range(6, MAX_LINKS):
            for row in range(ROWS):
                payload[row * MAX_LINKS + link] = int(rng.integers(0, 1 << 63)) | 1 << 63
    return payload


# Directed events of photons as (pT, eta, phi). With no tracks there is no vertex, so every
# photon keeps weight 256 and becomes a candidate of its own pT.
DIRECTED = {
    "back to back": [(100, 0, 100), (100, 0, -620)],
    "four at right angles": [(50, 0, 0), (50, 300, 360), (50, -300, -720), (50, 600, -360)],
    "back to back on the seam": [(300, 40, 719), (300, -40, -1), (7, 0, 719), (7, 0, -1)],
    "one at phi -720": [(200, 0, -720)],
    "one at phi 719": [(200, 0, 719), (1, 10, 0)],
    "eighteen seeds": [(100 - i, -750 + 300 * (i % 6), [-480, 0, 480][i // 6]) for i in range(18)],
    "cone edges": [(200, 0, 700), (7, 92, 705), (7, 91, 700), (7, 300, 702), (7, 65, -675),
                   (7, 0, -648), (7, 0, -649), (6, -91, 609)],
    "rank in two cones": [(200, 0, 0), (150, 0, 150), (20, 0, 80), (20, 0, 70)],
    "jets at JET_PT_MIN": [(60, -600, 0), (60, 0, 0), (59, 600, 0), (61, 0, 400),
                           (60, 0, -400)],
    "jet pT saturated": [(30000, 0, 0), (30000, 5, 5), (30000, -5, 0), (6, 0, 3)],
}


def directed_event(large, name):
    payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
    links = KIND_LINKS[large]["em"]
    for index, (pt, eta, phi) in enumerate(DIRECTED[name]):
        link = links[index % len(links)]
        row = index // len(links)
        payload[row * MAX_LINKS + link] = (1 << 63 | pt << 47 | (eta & 0x7FF) << 36
                                           | (phi & 0x7FF) << 25)
    return payload


# Tau events

PARTICLES = {"h+": (CHARGED_HADRON, 1), "h-": (CHARGED_HADRON, 0), "e+": (ELECTRON, 1),
             "e-": (ELECTRON, 0), "mu+": (MUON, 1), "mu-": (MUON, 0), "n0": (NEUTRAL_HADRON, 0),
             "g": (PHOTON, 0)}


def around(eta, phi, members):
    """Candidates (pT, eta, phi, id, charge) from (particle, pT, deta, dphi) about an axis."""
    return [(pt, eta + deta, wrap(phi + dphi)) + PARTICLES[particle]
            for particle, pt, deta, dphi in members]


def tau_config(**registers):
    """Registers under which the input objects of a tau event come out as candidates of their own
    pT. The lowest median and the highest inverse RMS saturate the weight of every neutral with a
    track in its cone, and link limits of 0 link only objects on the same spot."""
    config = Config()
    config.qual_min = 0
    config.pt_min = 0
    config.zcut = 1023
    config.limit_had = config.limit_em = config.limit_mu = 0
    config.neutral_pt_min = 0
    config.median = [-(1 << 23)] * 8
    config.invrms = [0xFFFF] * 8
    config.res_thr = [0] * 64
    for name, value in registers.items():
        setattr(config, name, value)
    return config


def tau_payload(large, candidates, vertex_z=0):
    """Input objects of candidates: a track for every charged one, with an EM cluster or a muon on
    the same spot for an electron or a muon."""
    words = {kind: [] for kind in KINDS}
    for pt, eta, phi, kind, charge in candidates:
        position = 1 << 63 | (eta & 0x7FF) << 36 | (phi & 0x7FF) << 25
        if kind in (CHARGED_HADRON, ELECTRON, MUON):
            words["track"].append(position | pt << 47 | (vertex_z & 0x3FF) << 15 | charge << 14
                                  | 7 << 11)
        if kind == ELECTRON:
            words["em"].append(position | 1 << 47)
        elif kind == MUON:
            words["muon"].append(position | 1 << 47 | charge << 24 | 15 << 20)
        elif kind == NEUTRAL_HADRON:
            words["hadronic"].append(position | pt << 47)
        elif kind == PHOTON:
            words["em"].append(position | pt << 47)
    payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
    for kind, kind_words in words.items():
        links = KIND_LINKS[large][kind]
        for index, word in enumerate(kind_words):
            row = index // len(links)
            assert row < ROWS
            payload[row * MAX_LINKS + links[index % len(links)]] = word
    return payload


def rank_words(rng, candidates, nulls=0.0, flags=None, displaced=0.5):
    """Output ranks of candidates in descending pT, with null ranks placed at random. With flags,
    a random stream of its own, charged candidates carry the displaced bit at the given rate."""
    words = []
    for pt, eta, phi, kind, charge in sorted(candidates, key=lambda c: -c[0]):
        while rng is not None and rng.random() < nulls:
            words.append(0)
        charged = kind in (CHARGED_HADRON, ELECTRON, MUON)
        z0 = int(rng.integers(-512, 512)) if rng is not None and charged else 0
        weight = 256 if charged or rng is None else int(rng.integers(1, 257))
        flag = charged and flags is not None and flags.random() < displaced
        words.append(Candidate(pt, eta, phi, kind, z0, weight, charge if charged else 0, 0,
                               flag).word())
    return (words + [0] * 128)[:128]


EDGE_POINTS = {}


def cone_point(rng, cone, inside):
    """(deta, dphi) inside the signal cone, often on its edge, or outside it within the jet cone."""
    cone = min(cone, 8403)
    if cone not in EDGE_POINTS:
        EDGE_POINTS[cone] = [(a, b) for a in range(-91, 92) for b in range(-91, 92)
                             if cone - 1 <= a * a + b * b <= cone + 1]
    edge = [(a, b) for a, b in EDGE_POINTS[cone] if (a * a + b * b <= cone) == inside]
    if edge and rng.random() < 0.2:
        return edge[int(rng.integers(0, len(edge)))]
    for _ in range(100):
        reach = math.isqrt(cone) if inside else 91
        a, b = (int(x) for x in rng.integers(-reach, reach + 1, size=2))
        if (a * a + b * b <= cone) == inside and a * a + b * b <= 8403:
            return a, b
    return 0, 0


def tau_candidates(rng, cone):
    """Jets seeded by a charged hadron with one or three prongs and photons in the signal cone and
    other candidates outside it, now and then with a lepton, a fourth prong or a wrong charge."""
    candidates = []
    for _ in range(int(rng.choice([1, 2, 4, 7, 9, 12]))):
        eta = int(rng.integers(-1000, 1000))
        phi = int(rng.choice([int(rng.integers(-720, 720)), 719, -720, 715]))
        top = int(rng.choice([int(rng.integers(20, 400)), 80, 100, 65535]))
        charge = int(rng.integers(0, 2))
        members = [(top, 0, 0, CHARGED_HADRON, charge)]
        inside = [CHARGED_HADRON] * int(rng.choice([0, 0, 2, 2, 1, 3, 4]))
        inside += [PHOTON] * int(rng.integers(0, 4))
        if rng.random() < 0.15:
            inside.append(int(rng.choice([ELECTRON, MUON, NEUTRAL_HADRON])))
        outside = [int(rng.choice([CHARGED_HADRON, PHOTON, NEUTRAL_HADRON, ELECTRON]))
                   for _ in range(int(rng.integers(0, 3)))]
        for kind, is_inside in [(k, True) for k in inside] + [(k, False) for k in outside]:
            deta, dphi = cone_point(rng, cone, is_inside)
            if (deta, dphi) == (0, 0):
                continue
            pt = int(rng.integers(1, max(2, min(top, 200))))

            # Alternate the prong charges so that most three-prong sums are +1 or -1
            if kind == CHARGED_HADRON:
                charge = 1 - charge if rng.random() < 0.8 else charge
                member_charge = charge
            elif kind in (ELECTRON, MUON):
                member_charge = int(rng.integers(0, 2))
            else:
                member_charge = 0
            members.append((pt, deta, dphi, kind, member_charge))
        for pt, deta, dphi, kind, member_charge in members:
            if -1024 <= eta + deta <= 1023:
                candidates.append((pt, eta + deta, wrap(phi + dphi), kind, member_charge))
    return candidates


KIND_OF = {CHARGED_HADRON: "track", ELECTRON: "track", MUON: "track",
           NEUTRAL_HADRON: "hadronic", PHOTON: "em"}


def tau_event(rng, large, config):
    """Tau-rich input event with at most one object on a spot and no more than the links hold."""
    room = {kind: ROWS * len(KIND_LINKS[large][kind]) for kind in KINDS}
    spots = set()
    kept = []
    for candidate in tau_candidates(rng, config.tau_signal_dr2):
        needs = [KIND_OF[candidate[3]]]
        needs += {ELECTRON: ["em"], MUON: ["muon"]}.get(candidate[3], [])
        if candidate[1:3] in spots or any(room[kind] == 0 for kind in needs):
            continue
        for kind in needs:
            room[kind] -= 1
        spots.add(candidate[1:3])
        kept.append(candidate)
    return tau_payload(large, kept, int(rng.integers(-30, 30)))


# Directed tau cases as (name, registers over tau_config, candidates, situation). The situation
# is a test of the event objects and the configuration that the case exists to reach.

def jet_taus(objects):
    return [jet["tau"] for jet in objects["jets"]]


def any_tau(objects, test):
    return any(test(tau) for tau in jet_taus(objects))


def has_member(tau, kind, in_signal=True):
    return any(c[3] == kind for c in (tau["signal"] if in_signal else tau["jet"]["members"]))


def prong_at(tau, dr2, in_signal):
    members = tau["signal"] if in_signal else [c for c in tau["jet"]["members"]
                                               if c not in tau["signal"]]
    return any(c[3] == CHARGED_HADRON and distance(c, tau["jet"]["seed"]) == dr2
               for c in members)


def shared_prong(objects, config):
    cone = min(config.tau_signal_dr2, 8403)
    return any(c[3] == CHARGED_HADRON and c is not jet["seed"]
               and distance(c, other["seed"]) <= cone
               for jet in objects["jets"] for other in objects["jets"] if other is not jet
               for c in jet["members"])


def order_differs(objects):
    tau_jets = [tau["jet"]["order"] for tau in objects["taus"]]
    return len(tau_jets) > 1 and tau_jets != [jet["order"] for jet in objects["sent"]
                                              if jet["tau"]["is_tau"]]


NINE = [("h+" if i % 2 else "h-", pt, -800 + 200 * i, [-480, 0, 480][i % 3])
        for i, pt in enumerate([300, 250, 250, 200, 180, 160, 150, 140, 120])]
THREE_PRONGS = [(60, 0, 0), (30, 10, 5), (20, -8, 12)]


def prongs(charges, extra=()):
    places = THREE_PRONGS + [(15, 5, -15), (12, -12, -10)]
    return [(particle, pt, deta, dphi)
            for particle, (pt, deta, dphi) in zip(charges, places)] + list(extra)


TAU_CASES = [
    ("one prong", {}, around(100, 200, [("h-", 100, 0, 0), ("g", 5, 3, 4)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 0 and t["photon_pt"] == 5)),
    ("neutral pion one below TAU_PI0_PT", {},
     around(100, 200, [("h+", 100, 0, 0), ("g", 5, 3, 4), ("g", 4, -6, 2)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 0
                          and t["photon_pt"] == c.tau_pi0_pt - 1)),
    ("neutral pion at TAU_PI0_PT", {},
     around(100, 200, [("h+", 100, 0, 0), ("g", 6, 3, 4), ("g", 4, -6, 2)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 1
                          and t["photon_pt"] == c.tau_pi0_pt)),
    ("three prongs charge +1", {}, around(100, 200, prongs(["h+", "h+", "h-"])),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2 and t["positive"])),
    ("three prongs charge -1", {}, around(100, 200, prongs(["h-", "h+", "h-"])),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2 and not t["positive"])),
    ("three prongs charge +3", {}, around(100, 200, prongs(["h+", "h+", "h+"])),
     lambda o, c: any_tau(o, lambda t: t["prongs"] == 3 and t["charge"] == 3
                          and t["pt"] >= c.tau_pt_min and not t["is_tau"])),
    ("three prongs charge -3", {}, around(100, 200, prongs(["h-", "h-", "h-"])),
     lambda o, c: any_tau(o, lambda t: t["prongs"] == 3 and t["charge"] == -3
                          and t["pt"] >= c.tau_pt_min and not t["is_tau"])),
    ("two charged hadrons", {}, around(100, 200, prongs(["h+", "h-"], [("g", 20, -3, 3)])),
     lambda o, c: any_tau(o, lambda t: t["prongs"] == 2 and t["pt"] >= c.tau_pt_min
                          and not t["is_tau"])),
    ("four charged hadrons", {}, around(100, 200, prongs(["h+", "h+", "h-", "h-"])),
     lambda o, c: any_tau(o, lambda t: t["prongs"] == 4 and not t["is_tau"])),
    ("five charged hadrons", {}, around(100, 200, prongs(["h+", "h+", "h-", "h+", "h-"])),
     lambda o, c: any_tau(o, lambda t: t["prongs"] == 5 and t["charge"] == 1
                          and not t["is_tau"])),
    ("electron in the signal cone", {}, around(100, 200, [("h+", 100, 0, 0), ("e-", 20, 5, 5)]),
     lambda o, c: any_tau(o, lambda t: t["lepton"] and has_member(t, ELECTRON)
                          and t["prongs"] == 1 and t["pt"] >= c.tau_pt_min
                          and not t["is_tau"])),
    ("muon in the signal cone", {}, around(100, 200, [("h-", 100, 0, 0), ("mu+", 20, -5, 5)]),
     lambda o, c: any_tau(o, lambda t: t["lepton"] and has_member(t, MUON)
                          and t["prongs"] == 1 and t["pt"] >= c.tau_pt_min
                          and not t["is_tau"])),
    ("electron outside the signal cone", {},
     around(100, 200, [("h+", 100, 0, 0), ("e+", 20, 40, 30)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and has_member(t, ELECTRON, False)
                          and t["isolation"] == 20)),
    ("neutral hadron in the signal cone", {},
     around(100, 200, [("h+", 100, 0, 0), ("n0", 30, 5, 5)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and has_member(t, NEUTRAL_HADRON)
                          and t["pt"] == 100 and t["isolation"] == 30)),
    ("charged hadron on the signal cone edge", {"tau_signal_dr2": 400},
     around(100, 200, prongs(["h+"], [("h+", 30, 20, 0), ("h-", 20, -10, 10)]))
     + around(-400, -300, [("h-", 100, 0, 0), ("h+", 30, 20, 1)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2 and prong_at(t, 400, True))
     and any_tau(o, lambda t: t["is_tau"] and t["prongs"] == 1 and prong_at(t, 401, False))),
    ("charged hadrons next to the default signal cone edge", {},
     around(100, 200, prongs(["h+"], [("h+", 30, 21, 9), ("h-", 20, -10, 10)]))
     + around(-400, -300, [("h-", 100, 0, 0), ("h+", 30, 23, 0)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2 and prong_at(t, 522, True))
     and any_tau(o, lambda t: t["is_tau"] and t["prongs"] == 1 and prong_at(t, 529, False))),
    ("isolation at the bound", {}, around(100, 200, [("h+", 100, 0, 0), ("g", 25, 40, 0)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["isolated"]
                          and 256 * t["isolation"] == c.tau_iso * t["pt"])),
    ("isolation one over the bound", {}, around(100, 200, [("h+", 100, 0, 0), ("g", 26, 40, 0)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and not t["isolated"]
                          and 256 * (t["isolation"] - 1) <= c.tau_iso * t["pt"])),
    ("tau pT at TAU_PT_MIN", {}, around(100, 200, [("h+", 70, 0, 0), ("g", 10, 3, 4)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["pt"] == c.tau_pt_min)),
    ("tau pT one below TAU_PT_MIN", {}, around(100, 200, [("h+", 70, 0, 0), ("g", 9, 3, 4)]),
     lambda o, c: any_tau(o, lambda t: t["near_miss"] and t["pt"] == c.tau_pt_min - 1)),
    ("TAU_SIGNAL_DR2 9000", {"tau_signal_dr2": 9000},
     around(100, 200, [("h+", 100, 0, 0), ("h+", 30, 91, 11), ("h-", 20, -10, 10)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2
                          and prong_at(t, 8402, True))),
    ("TAU_SIGNAL_DR2 65535", {"tau_signal_dr2": 65535},
     around(100, 200, [("h-", 100, 0, 0), ("h-", 30, -11, -91), ("h+", 20, 10, -10)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["mode"] == 2
                          and prong_at(t, 8402, True))),
    ("eight taus", {}, [(pt, eta, phi) + PARTICLES[particle]
                        for particle, pt, eta, phi in NINE[:8]],
     lambda o, c: len(o["taus"]) == 8 and not o["tau_overflow"]),
    ("nine taus", {}, [(pt, eta, phi) + PARTICLES[particle] for particle, pt, eta, phi in NINE],
     lambda o, c: len(o["all_taus"]) == 9 and len(o["taus"]) == 8 and o["tau_overflow"]),
    ("tau order differs from jet order", {},
     around(100, 200, [("h+", 150, 0, 0), ("g", 140, 40, 0), ("g", 140, 0, 50)])
     + around(-400, -300, [("h-", 200, 0, 0)]),
     lambda o, c: order_differs(o)),
    ("photon seed", {}, around(100, 200, [("g", 120, 0, 0), ("h+", 100, 10, 10)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["jet"]["seed"][3] == PHOTON)),
    ("taus across the phi seam", {},
     around(100, 715, [("h+", 100, 0, 0), ("g", 12, 2, 8)])
     + around(-300, -718, [("h-", 100, 0, 0), ("h+", 40, 3, -4), ("h-", 30, -5, 6)]),
     lambda o, c: sum(1 for t in jet_taus(o) if t["is_tau"] and any(
         abs(m[2] - t["jet"]["seed"][2]) > 720 for m in t["signal"])) == 2),
    ("prong in the signal cone of another jet", {},
     around(100, 200, [("h+", 200, 0, 0), ("h-", 150, 0, 92), ("h+", 30, 0, 80)]),
     lambda o, c: shared_prong(o, c) and len(o["all_taus"]) == 2),
    ("tau pT saturated", {}, around(100, 200, [("h+", 65535, 0, 0), ("g", 30000, 3, 4)]),
     lambda o, c: any_tau(o, lambda t: t["is_tau"] and t["pt"] == 65535
                          and t["photon_pt"] == 30000)),
]


def random_lost(rng, ranked_counts):
    lost = []
    for count in ranked_counts:
        roll = rng.random()
        if roll < 0.5:
            lost.append(0)
        elif roll < 0.7:
            lost.append(1 << min(count, 31))
        elif roll < 0.85:
            lost.append(1 << int(rng.integers(0, 32)) | 1 << int(rng.integers(0, 4)))
        else:
            lost.append(int(rng.integers(0, 1 << 32)))
    return lost


def random_error(rng, large):
    links = 16 if large else 6
    mask = (1 << links) - 1
    error = 0
    if rng.random() < 0.3:
        error = int(rng.integers(0, 1 << 48)) & (mask | mask << 16 | mask << 32)
        error |= int(rng.integers(0, 16)) << 57
    return error


def known_reason(difference, case):
    for entry in KNOWN_DIFFERENCES:
        if difference[0].startswith(entry["field"]) and entry["applies"](case):
            return entry["reason"]
    return None


def run_build(lib, large, seed, events, report):
    rng = np.random.default_rng([seed, large])
    lib.bpf_model_init(large)
    lib.bpf_gen_init(large, seed)
    config = Config()
    apply_config(lib, config)
    stats = new_stats()
    for event in range(events):
        # Default registers for the first third, then a new random set every 8 events
        if event >= events // 3 and event % 8 == 0:
            config = random_config(rng)
            apply_config(lib, config)

        # Source: the project's generator in turn with own edge events, tau events, empties and
        # full regions
        choice = event % 4
        directed = list(DIRECTED)
        if event % 50 == 0:
            source = "empty"
            payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
        elif 1 <= event <= len(directed) or event % 25 == 1:
            name = directed[event - 1 if event <= len(directed) else (event // 25) % len(directed)]
            source = f"directed event {name}"
            payload = directed_event(large, name)
        elif choice in (0, 1):
            mode = (event // 2) % GEN_MODES
            source = f"generator mode {mode}"
            lib.bpf_gen_set(b"reserved_noise", int(event % 3 == 0))
            lib.bpf_gen_set(b"null_noise", int(event % 5 == 0))
            payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
            lib.bpf_gen_event(mode, payload)
        elif choice == 2:
            source = "edge event"
            payload = edge_event(rng, large)
        elif event % 8 == 3:
            source = "tau event"
            payload = tau_event(rng, large, config)
        else:
            region = int(rng.integers(0, REGIONS[large]))
            source = f"crowded region {region}"
            payload = edge_event(rng, large, full_region=region)

        check_event(lib, large, rng, config, payload, (seed, event, source), stats, report)
    return stats


def new_stats():
    return {"events": 0, "lost": 0, "objects": 0, "candidates": 0, "overflow": 0, "vertex": 0,
            "empty": 0, "full": 0, "known": 0, "failed": 0, "taus": 0, "tau overflow": 0,
            "displaced": 0}


def check_event(lib, large, rng, config, payload, origin, stats, report):
    """One event through the spec side and the model, with a lost-rank sort now and then."""
    seed, event, source = origin
    tag = [int(rng.integers(0, 594)), int(rng.integers(0, 3564)), int(rng.integers(0, 1 << 24)),
           int(rng.integers(0, 2))]
    error = random_error(rng, large)
    spec = spec_event(large, config, payload, error, tag)
    model = model_event(lib, large, payload, error, tag)
    case = {"large": large, "seed": seed, "event": event, "source": source, "config": config,
            "spec": spec}
    differences = compare(large, spec, model)

    if rng.random() < 0.4:
        lost = random_lost(rng, [len(r) for r in spec["ranked"]])
        lost_ranks = global_sort(spec["ranked"], lost)
        lost_words, lost_objects = model_lost(lib, large, lost)
        differences += compare_lost(lost_ranks, lost_words)
        differences += compare_objects("lost ranks, ", objects_frame(lost_ranks, config, tag),
                                       lost_objects)
        stats["lost"] += 1

    stats["events"] += 1
    stats["objects"] += len(spec["objects"])
    stats["candidates"] += sum(len(r) for r in spec["ranked"])
    stats["overflow"] += int(spec["words"][FRAME_WORDS] >> 48 & 0x1FF != 0)
    stats["vertex"] += spec["vertex"]["valid"]
    stats["empty"] += int(not spec["objects"])
    stats["full"] += int(any(sum(r.counts["track"]) == 32 for r in spec["regions"]))
    stats["taus"] += len(spec["event_objects"]["all_taus"])
    stats["tau overflow"] += int(spec["event_objects"]["tau_overflow"])
    stats["displaced"] += sum(w >> 63 & w >> 1 & 1 for w in spec["output_ranks"])
    if not differences:
        return
    known = [known_reason(d, case) for d in differences]
    if all(known):
        stats["known"] += 1
        report.append(("known", case, differences, known))
    else:
        stats["failed"] += 1
        report.append(("fail", case, differences, known))


# Displaced tracks

def displaced_config(rng):
    """Random registers with the displaced rule on, DISP_D0 often low and DISP_ZCUT on either
    side of PU_ZCUT."""
    config = random_config(rng)
    config.disp_d0 = pick(rng, [0, 1, 2, 5, 10, 10, 100, 500, 1022, 1023,
                                int(rng.integers(0, 1024))])
    config.disp_zcut = pick(rng, [0, 1, 5, 20, 25, 100, 200, 1023, int(rng.integers(0, 1024))])
    return config


def with_d0(rng, large, payload, threshold):
    """Track words of a payload given d0 values on the magnitude edges and around DISP_D0."""
    edges = [-1024, -1023, 1023, 0, threshold - 1, threshold, threshold + 1, 1 - threshold,
             -threshold, -threshold - 1]
    for link in KIND_LINKS[large]["track"]:
        for row in range(ROWS):
            index = row * MAX_LINKS + link
            word = int(payload[index])
            if not word >> 63:
                continue
            roll = rng.random()
            if roll < 0.4:
                d0 = pick(rng, edges)
            elif roll < 0.7:
                d0 = int(rng.integers(-1024, 1024))
            else:
                continue
            d0 = max(-1024, min(1023, d0))
            payload[index] = word & ~0x7FF | d0 & 0x7FF


def aim_at_windows(rng, large, config, payload):
    """Moves tracks that stay out of the vertex histogram onto the edges of the two z windows and
    makes most of them displaced. The vertex is the same afterwards."""
    vertex = find_vertex(config, objects_of(payload, large))
    if not vertex["valid"]:
        return
    edges = []
    for zcut in (config.zcut, config.disp_zcut):
        low = vertex["z"] + vertex["frac"] - zcut
        high = vertex["z"] + zcut
        edges += [low - 1, low, high, high + 1]
    edges = [z for z in edges if -512 <= z <= 511]
    if not edges:
        return
    displaced = [config.disp_d0 + 1, -config.disp_d0 - 1, -1024, 1023]
    displaced = [d for d in displaced if -1024 <= d <= 1023 and min(abs(d), 1023) > config.disp_d0]
    for link in KIND_LINKS[large]["track"]:
        for row in range(ROWS):
            index = row * MAX_LINKS + link
            word = int(payload[index])
            quality = word >> 11 & 7
            pt = word >> 47 & 0xFFFF
            if not word >> 63 or (quality >= config.qual_min and pt >= config.pt_min):
                continue
            if rng.random() < 0.5:
                continue
            word = word & ~(0x3FF << 15) | (pick(rng, edges) & 0x3FF) << 15
            if displaced and rng.random() < 0.7:
                word = word & ~0x7FF | pick(rng, displaced) & 0x7FF
            payload[index] = word


DISPLACED_MODES = [0, 0, 12, 3, 10, 0, 4, 9]


def run_displaced_build(lib, large, seed, events, report):
    """Events with displaced tracks under registers with the displaced rule on: the generator's
    long-lived decays and prompt d0, and own edge events with d0 on its edges."""
    rng = np.random.default_rng([seed, large, 13])
    lib.bpf_model_init(large)
    lib.bpf_gen_init(large, seed + 29)
    lib.bpf_gen_set(b"displaced_x10", 30)
    config = Config()
    config.disp_d0 = 10
    config.disp_zcut = 100
    apply_config(lib, config)
    stats = new_stats()
    for event in range(events):
        if event > 0 and event % 8 == 0:
            config = displaced_config(rng)
            apply_config(lib, config)
        payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
        choice = event % 4
        if choice in (0, 1):
            mode = DISPLACED_MODES[(event // 2) % len(DISPLACED_MODES)]
            source = f"displaced generator mode {mode}"
            lib.bpf_gen_set(b"reserved_noise", int(event % 3 == 0))
            lib.bpf_gen_event(mode, payload)
        elif choice == 2:
            source = "edge event with d0"
            payload = edge_event(rng, large)
            with_d0(rng, large, payload, config.disp_d0)
        else:
            region = int(rng.integers(0, REGIONS[large]))
            source = f"crowded region {region} with d0"
            payload = edge_event(rng, large, full_region=region)
            with_d0(rng, large, payload, config.disp_d0)
        aim_at_windows(rng, large, config, payload)
        check_event(lib, large, rng, config, payload, (seed, event, source), stats, report)
    lib.bpf_gen_set(b"displaced_x10", 0)
    lib.bpf_gen_set(b"reserved_noise", 0)
    return stats


def output_candidates(output_ranks):
    return sorted((w >> 47 & 0xFFFF, signed(w >> 36, 11), signed(w >> 25, 11), w >> 22 & 7,
                   w >> 2 & 1) for w in output_ranks if w >> 63)


def run_tau_cases(lib, large, seed):
    """Directed tau cases through the whole chain and straight from their ranks. Returns the
    cases that missed their situation and the differences from the model."""
    rng = np.random.default_rng([seed, large, 3])
    lib.bpf_model_init(large)
    failures = []
    missed = []
    build = "large" if large else "small"
    for event, (name, registers, candidates, situation) in enumerate(TAU_CASES):
        config = tau_config(**registers)
        apply_config(lib, config)
        tag = [event, 6 * event, 1, 0]
        payload = tau_payload(large, candidates)
        spec = spec_event(large, config, payload, 0, tag)
        model = model_event(lib, large, payload, 0, tag)
        differences = compare(large, spec, model)
        if output_candidates(spec["output_ranks"]) != sorted(candidates):
            missed.append(f"{build} tau case {name}: the chain did not give its candidates")
        if not situation(spec["event_objects"], config):
            missed.append(f"{build} tau case {name}: its situation was not reached")

        # The same candidates as output ranks, with null ranks between them on the second pass
        for nulls in (0.0, 0.3):
            ranks = rank_words(rng if nulls else None, candidates, nulls)
            objects = event_objects(ranks, config)
            if not situation(objects, config):
                missed.append(f"{build} tau case {name} from ranks: its situation was not "
                              f"reached")
            expected = objects_frame(ranks, config, tag, objects=objects)[:OBJECT_WORDS]
            differences += compare_objects("from ranks, ", expected,
                                           model_objects(lib, ranks, config))
        for field, expected, got in differences:
            failures.append(f"{build} tau case {name} ({config.describe()}): {field}: spec "
                            f"{expected}, model {got}")
    return missed, failures


def run_rank_checks(lib, seed, count):
    """Objects of random tau-rich rank lists under random registers. Returns the failures."""
    rng = np.random.default_rng([seed, 5])
    flags = np.random.default_rng([seed, 5, 1])
    failures = []
    for index in range(count):
        config = Config() if index % 4 == 0 else random_config(rng)
        if index % 3 == 1:
            config.jet_seed_pt = min(config.jet_seed_pt, 60)
            config.tau_pt_min = min(config.tau_pt_min, 200)
        candidates = tau_candidates(rng, config.tau_signal_dr2)
        ranks = rank_words(rng, candidates, float(rng.choice([0.0, 0.0, 0.05, 0.3])), flags,
                           float(flags.choice([0.0, 0.1, 0.5, 1.0])))
        expected = objects_frame(ranks, config, [0, 0, 0, 0])[:OBJECT_WORDS]
        for field, a, b in compare_objects("", expected, model_objects(lib, ranks, config)):
            failures.append(f"rank list {index} ({config.describe()}): {field}: spec {a}, "
                            f"model {b}")

    # Crowded jets, whose displaced counts reach and pass 15
    for index, members in enumerate([14, 15, 16, 17, 40, 128]):
        config = Config()
        candidates = [(200 - k, int(flags.integers(-40, 41)), int(flags.integers(-40, 41)),
                       CHARGED_HADRON, k & 1) for k in range(members)]
        ranks = rank_words(None, candidates, 0.0, flags, float(flags.choice([0.9, 1.0])))
        objects = event_objects(ranks, config)
        expected = objects_frame(ranks, config, [0, 0, 0, 0], objects=objects)[:OBJECT_WORDS]
        for field, a, b in compare_objects("", expected, model_objects(lib, ranks, config)):
            failures.append(f"crowded jet {index}: {field}: spec {a}, model {b}")
        displaced = sum(w >> 63 & w >> 1 & 1 for w in ranks)
        if objects["sent"][0]["displaced"] != min(displaced, 15):
            failures.append(f"crowded jet {index}: the jet did not take its {displaced} "
                            f"displaced constituents")
    return failures


# Clocked run

ORBIT_CLOCKS = 39204
FIRST_BC0 = 10
REG_CTRL = 0x008
REG_EVENTS = 0x74C
REG_JET_OVERFLOW = 0x750
REG_TAU_OVERFLOW = 0x754


def slot_start(orbit, slot):
    return FIRST_BC0 + ORBIT_CLOCKS * orbit + 66 * slot


def link_frame(link, crossing, orbit, rows):
    header = 0xBC5A << 48 | crossing << 36 | orbit << 12 | link << 8
    body = [header] + [int(w) for w in rows]
    return body + [0xE7A5 << 48 | crc32(body)]


def signal_payload(large):
    """Eight tracks of pT 80 at z0 120 with d0 of 300 or -300 and a pile-up vertex of 40 units
    at z0 -100, with a photon between the signal tracks. With DISP_D0 below 300 the signal tracks
    are displaced, so the photon has no neighbours."""
    words = {kind: [] for kind in KINDS}
    for k in range(8):
        d0 = 300 if k % 2 else -300
        words["track"].append(1 << 63 | 80 << 47 | (20 * k & 0x7FF) << 36 | (15 * k & 0x7FF) << 25
                              | (120 & 0x3FF) << 15 | (k & 1) << 14 | 7 << 11 | d0 & 0x7FF)
    for k in range(10):
        words["track"].append(1 << 63 | 4 << 47 | (-500 + 30 * k & 0x7FF) << 36
                              | (-300 & 0x7FF) << 25 | (-100 & 0x3FF) << 15 | 7 << 11)
    words["em"].append(1 << 63 | 50 << 47 | (70 & 0x7FF) << 36 | (52 & 0x7FF) << 25)
    payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
    for kind, kind_words in words.items():
        links = KIND_LINKS[large][kind]
        for index, word in enumerate(kind_words):
            payload[index // len(links) * MAX_LINKS + links[index % len(links)]] = word
    return payload


def clocked_run(lib, large, seed):
    """Frames through the model's front end over an orbit boundary. Output buffer double-bit
    errors, a commit of new jet and tau thresholds, CTRL.CLEAR and the EVENTS, JET_OVERFLOW and
    TAU_OVERFLOW counters are checked against the spec side. Returns (events compared,
    failures)."""
    rng = np.random.default_rng([seed, large, 7])
    links = 16 if large else 6
    lib.bpf_model_init(large)
    lib.bpf_gen_init(large, seed + 11)
    lib.bpf_gen_set(b"reserved_noise", 0)
    lib.bpf_gen_set(b"null_noise", 0)
    banks = [Config(), Config()]
    banks[1].jet_seed_pt = 30
    banks[1].jet_pt_min = 20
    banks[1].tau_signal_dr2 = 900
    banks[1].tau_pt_min = 100
    banks[1].tau_pi0_pt = 20
    banks[1].tau_iso = 128
    banks[1].disp_d0 = 10
    banks[1].disp_zcut = 100
    failures = []

    # Slots with content: generator events, and directed ones for the overflow flags. The nine
    # taus are single charged hadrons, so they are taus under either bank. Of the two jets added
    # to them, the one of pT 90 is a tau under bank 0 only and the three prongs under bank 1 only,
    # so either bank sends ten taus, but different ones.
    nine_taus = next(candidates for name, _, candidates, _ in TAU_CASES if name == "nine taus")
    bank_taus = (nine_taus + around(-700, 240, [("h-", 90, 0, 0)])
                 + around(700, -240, [("h+", 150, 0, 0), ("h+", 30, 24, 12), ("h-", 20, -10, 10)]))
    content = {}
    for orbit, slots in ((0, range(6, 30)), (1, range(0, 24))):
        for slot in slots:
            if slot % 8 == 3:
                payload = directed_event(large, "eighteen seeds")
            elif slot % 8 == 5:
                payload = tau_payload(large, bank_taus)
            else:
                payload = np.zeros(ROWS * MAX_LINKS, dtype=np.uint64)
                lib.bpf_gen_event(int(slot % GEN_MODES), payload)
                if slot % 8 == 7:
                    payload = signal_payload(large)
            content[(orbit, slot)] = payload

    # Double-bit errors in the output buffers, two bits of one word
    late = {}
    for (orbit, slot) in content:
        if rng.random() < 0.5:
            continue
        touched = [0, 0]
        for link in (0, 1):
            if rng.random() < 0.6:
                pair = int(rng.integers(0, 64))
                bits = rng.choice(72, size=2, replace=False)
                sequence = 594 * orbit + slot
                clock = slot_start(orbit, slot) + 72 + int(rng.integers(360, 397))
                for bit in bits:
                    lib.bpf_model_mem_flip(2, link, (sequence & 1) << 6 | pair, int(bit), clock)
                touched[link] = pair + 1
        late[(orbit, slot)] = touched

    # Commit early in orbit 0, a shadow write after the copy must not reach orbit 1
    commit_clock = slot_start(0, 40)
    complete_clock = commit_clock + 1000
    clear_clock = slot_start(0, 20) + 20
    last_clock = slot_start(1, 40)
    reads = {clear_clock, last_clock - 1}

    expected = {}
    counter_reads = 0
    frames = {}
    compared = 0
    up = (1 << links) - 1
    data = np.zeros(MAX_LINKS, dtype=np.uint64)
    word0 = ctypes.c_ulonglong()
    words = np.zeros(2 * FRAME_WORDS, dtype=np.uint64)
    tag = np.zeros(4, dtype=np.uint32)
    object_words = np.zeros(FRAME_WORDS, dtype=np.uint64)
    for clock in range(last_clock):
        if clock == commit_clock:
            for address, value in banks[1].registers():
                if address in (REG_JET_SEED_PT, REG_JET_PT_MIN, REG_TAU_SIGNAL_DR2,
                               REG_TAU_PT_MIN, REG_TAU_PI0_PT, REG_TAU_ISO, REG_DISP_D0,
                               REG_DISP_ZCUT):
                    lib.bpf_model_apb_write(address, value)
            lib.bpf_model_apb_write(REG_CTRL, 1)
        if clock == complete_clock:
            if lib.bpf_model_commit_complete():
                failures.append("commit completion not determined")
            lib.bpf_model_apb_write(REG_JET_SEED_PT, 1)
            lib.bpf_model_apb_write(REG_JET_PT_MIN, 0)
            lib.bpf_model_apb_write(REG_TAU_SIGNAL_DR2, 0)
            lib.bpf_model_apb_write(REG_TAU_PT_MIN, 65535)
            lib.bpf_model_apb_write(REG_DISP_D0, 1023)
            lib.bpf_model_apb_write(REG_DISP_ZCUT, 0)
        if clock == clear_clock:
            lib.bpf_model_apb_write(REG_CTRL, 4)

        # Frames of every slot on every link
        relative = clock - FIRST_BC0
        bc0 = int(relative >= 0 and relative % ORBIT_CLOCKS == 0)
        valid = ctrl = 0
        if relative >= 0:
            orbit, phase = divmod(relative, ORBIT_CLOCKS)
            slot, offset = divmod(phase, 66)
            if offset == 0:
                payload = content.get((orbit, slot))
                frames = {}
                for link in range(links):
                    rows = ([0] * ROWS if payload is None
                            else payload[link::MAX_LINKS][:ROWS])
                    frames[link] = link_frame(link, 6 * slot % 3564, orbit, rows)
                if payload is not None:
                    config = banks[orbit]
                    event_tag = [slot, 6 * slot % 3564, orbit, orbit]
                    spec = spec_event(large, config, payload, 0, event_tag)
                    if slot % 8 == 5:
                        taus = spec["event_objects"]["all_taus"]
                        bank_tau = [lambda t: t["pt"] == 90, lambda t: t["mode"] == 2][orbit]
                        if len(taus) != 10 or not any(bank_tau(t) for t in taus):
                            failures.append(f"clocked run slot {slot} of orbit {orbit} did not "
                                            f"make the taus of its bank")
                    if slot % 8 == 7:
                        flagged = sum(w >> 63 & w >> 1 & 1 for w in spec["output_ranks"])
                        if flagged != [0, 8][orbit]:
                            failures.append(f"clocked run slot {slot} of orbit {orbit} has "
                                            f"{flagged} displaced candidates")
                    ranks = [spec["words"][(r % 2) * FRAME_WORDS + 1 + r // 2] for r in range(128)]
                    touched = late.get((orbit, slot), [0, 0])
                    lost_words = list(spec["words"])
                    for link in (0, 1):
                        if touched[link]:
                            lost_words[link * FRAME_WORDS + touched[link]] = 0
                    expected[(orbit, slot)] = {
                        "words": lost_words,
                        "late": [int(bool(t)) for t in touched],
                        "objects": objects_frame(ranks, config, event_tag,
                                                 [int(bool(t)) for t in touched]),
                        "overflow": spec["object_words"][1] >> 34 & 1,
                        "tau overflow": spec["object_words"][1] >> 33 & 1,
                        "trailer": slot_start(orbit, slot) + 471 + 65,
                    }
                    if expected[(orbit, slot)]["overflow"] or expected[(orbit, slot)][
                            "tau overflow"]:
                        trailer = expected[(orbit, slot)]["trailer"]
                        reads |= {trailer - 1, trailer}
            if offset < 64:
                valid = up
                ctrl = up if offset in (0, 63) else 0
                for link in range(links):
                    data[link] = frames[link][offset]
        lib.bpf_model_clock(bc0, 0, valid, ctrl, up, data)

        while lib.bpf_model_event_ready():
            lib.bpf_model_pop_event(ctypes.byref(word0), words, tag)
            lib.bpf_model_event_objects(object_words)
            slot, crossing, orbit, epoch = (int(t) for t in tag)
            if (orbit, slot) not in expected:
                continue
            want = expected[(orbit, slot)]
            name = f"clocked {'large' if large else 'small'} orbit {orbit} slot {slot}"
            if crossing != 6 * slot % 3564 or epoch != orbit:
                failures.append(f"{name}: tag {list(map(int, tag))}")
            got = [int(w) for w in object_words]
            for field, a, b in compare_objects("", want["objects"], got):
                failures.append(f"{name}: {field} spec {a} model {b}")
            for link in (0, 1):
                first = link * FRAME_WORDS
                for index in range(first + (link == 1), first + FRAME_WORDS - 1):
                    a, b = want["words"][index], int(words[index])
                    if a != b:
                        failures.append(f"{name}: {word_field(index)} spec 0x{a:016x} "
                                        f"model 0x{b:016x}")
                trailer = int(words[first + FRAME_WORDS - 1])
                if trailer >> 30 & 1 != want["late"][link] or trailer >> 31 & 1 != orbit:
                    failures.append(f"{name}: link {link} trailer 0x{trailer:016x}")
            compared += 1

        # Counters on the trailer clock, from the clear on. Every slot sends an event.
        if clock in reads:
            first = clear_clock if clock >= clear_clock else 0
            counted = [e for e in expected.values() if first <= e["trailer"] <= clock]
            sent = sum(1 for orbit in (0, 1) for slot in range(594)
                       if first <= slot_start(orbit, slot) + 536 <= clock)
            pslverr = ctypes.c_int()
            registers = [(REG_JET_OVERFLOW, sum(e["overflow"] for e in counted)),
                         (REG_TAU_OVERFLOW, sum(e["tau overflow"] for e in counted)),
                         (REG_EVENTS, sent)]
            for address, value in registers:
                got = lib.bpf_model_apb_read(address, ctypes.byref(pslverr))
                if got != value or pslverr.value:
                    failures.append(f"register 0x{address:03x} reads {got} after clock {clock}, "
                                    f"spec {value}")
            counter_reads += 1

    if compared != len(content):
        failures.append(f"clocked run compared {compared} of {len(content)} events")
    if not any(e["overflow"] for e in expected.values()):
        failures.append("clocked run had no event with the jet overflow flag")
    for orbit in (0, 1):
        if not any(e["tau overflow"] for (o, _), e in expected.items() if o == orbit):
            failures.append(f"clocked run had no event with the tau overflow flag in orbit {orbit}")
    if not any(any(t) for t in late.values()):
        failures.append("clocked run had no output buffer error")
    if counter_reads < 4:
        failures.append(f"clocked run read the counters {counter_reads} times")
    if lib.bpf_model_ambiguity_count():
        failures.append("clocked run left the specification")
    return compared, failures


def check_tables(lib):
    ours = {0: TABLE_T, 1: TABLE_G, 2: TABLE_E, 3: TABLE_K}
    failures = []
    for table, values in ours.items():
        model_values = [lib.bpf_model_table(table, i) for i in range(len(values))]
        if model_values != values:
            failures.append(f"constant table {'TGEK'[table]} differs from its formula")
    return failures


def print_case(kind, case, differences, known, limit):
    build = "large" if case["large"] else "small"
    print(f"{kind}: seed {case['seed']} {build} event {case['event']} ({case['source']}, "
          f"{case['config'].describe()})")
    for difference, reason in list(zip(differences, known))[:limit]:
        field, expected, got = difference
        note = f" (known: {reason})" if reason else ""
        print(f"  {field}: spec {expected}, model {got}{note}")
    if len(differences) > limit:
        print(f"  and {len(differences) - limit} more differences")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "model-check")
    parser.add_argument("--model", type=Path, default=ROOT / "dv" / "model",
                        help="folder of the model sources, for a modified copy")
    parser.add_argument("--events", type=int, default=500, help="events per build")
    parser.add_argument("--displaced-events", type=int, default=300,
                        help="events per build with the displaced rule on")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--show", type=int, default=5, help="failing events printed")
    parser.add_argument("--rank-lists", type=int, default=2000,
                        help="random rank lists compared for the event objects")
    options = parser.parse_args()

    lib = build_library(options.build.resolve(), options.model.resolve())
    failures = check_tables(lib)
    report = []
    for large in (0, 1):
        stats = run_build(lib, large, options.seed, options.events, report)
        build = "large" if large else "small"
        print(f"{build}: {stats['events']} events ({stats['empty']} empty, {stats['full']} with a "
              f"full track store, {stats['overflow']} with an overflow bit, {stats['vertex']} with "
              f"a vertex), {stats['objects']} objects, {stats['candidates']} ranked candidates, "
              f"{stats['taus']} taus ({stats['tau overflow']} events with the tau overflow flag), "
              f"{stats['lost']} lost-rank sorts, {stats['failed']} events differ, "
              f"{stats['known']} with known differences only")
        if stats["events"] == 0 or stats["objects"] == 0 or stats["candidates"] == 0:
            failures.append(f"{build}: nothing was compared")
        if stats["displaced"]:
            failures.append(f"{build}: {stats['displaced']} displaced candidates at the reset "
                            f"DISP_D0")
    for large in (0, 1):
        stats = run_displaced_build(lib, large, options.seed, options.displaced_events, report)
        build = "large" if large else "small"
        print(f"{build} displaced: {stats['events']} events ({stats['vertex']} with a vertex), "
              f"{stats['objects']} objects, {stats['candidates']} ranked candidates, "
              f"{stats['displaced']} displaced output ranks, {stats['lost']} lost-rank sorts, "
              f"{stats['failed']} events differ, {stats['known']} with known differences only")
        if stats["events"] == 0 or stats["displaced"] == 0:
            failures.append(f"{build}: no displaced candidate was compared")

    print(f"jets, one pass against iterative: {JET_ALGORITHMS['compared']} frames compared "
          f"({JET_ALGORITHMS['with jets']} with jets), {JET_ALGORITHMS['differ']} differ")
    if JET_ALGORITHMS["differ"]:
        failures.append(f"one-pass jets differ from the iterative jets in "
                        f"{JET_ALGORITHMS['differ']} frames")
    if JET_ALGORITHMS["with jets"] == 0:
        failures.append("no frame with jets was compared against the iterative algorithm")

    for large in (0, 1):
        build = "large" if large else "small"
        missed, tau_failures = run_tau_cases(lib, large, options.seed)
        print(f"tau cases {build}: {len(TAU_CASES)} cases, {len(missed)} missed their situation, "
              f"{len(tau_failures)} differences")
        for failure in tau_failures[:options.show]:
            print(f"  {failure}")
        failures += missed
        if tau_failures:
            failures.append(f"tau cases {build} differ from the spec")
    rank_failures = run_rank_checks(lib, options.seed, options.rank_lists)
    print(f"rank lists: {options.rank_lists} compared, {len(rank_failures)} differ")
    for failure in rank_failures[:options.show]:
        print(f"  {failure}")
    if rank_failures:
        failures.append(f"{len(rank_failures)} objects words of rank lists differ from the spec")

    for large in (0, 1):
        compared, clocked_failures = clocked_run(lib, large, options.seed)
        print(f"clocked {'large' if large else 'small'}: {compared} events compared, "
              f"{len(clocked_failures)} differences")
        for failure in clocked_failures[:options.show]:
            print(f"  {failure}")
        if clocked_failures:
            failures.append(f"clocked {'large' if large else 'small'} run differs from the spec")

    shown = 0
    for kind, case, differences, known in report:
        if kind == "known" or shown < options.show:
            print_case("known difference" if kind == "known" else "difference", case,
                       differences, known, 4)
            shown += kind == "fail"
    failed = sum(1 for kind, *_ in report if kind == "fail")
    if failed:
        failures.append(f"{failed} events differ from the spec")
    print(f"taus: {TAUS['frames']} frames, {TAUS['frames with taus']} with taus, "
          f"{TAUS['mode 0']} one prong, {TAUS['mode 1']} one prong with a neutral pion, "
          f"{TAUS['mode 2']} three prongs, {TAUS['overflow']} with the tau overflow flag")
    print("cases reached: " + ", ".join(f"{name} {COVER[name]}" for name in COVER_POINTS))
    missed = [name for name in COVER_POINTS if COVER[name] == 0]
    if missed:
        failures.append("cases never reached: " + ", ".join(missed))
    ambiguities = lib.bpf_model_ambiguity_count()
    if ambiguities:
        failures.append(f"the model flagged {ambiguities} situations outside the spec")
    for failure in failures:
        print(f"FAIL model_check: {failure}")
    if failures:
        return 1
    print("PASS model_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
