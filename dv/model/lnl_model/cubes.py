"""Seeded synthetic cube sets with 2% care bits."""

import json
import pathlib

import numpy as np

from .encoder import CubePattern

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def parameters():
    return json.loads((CASES / "cube_sets.json").read_text())


def uniform_cubes(patterns, chain_count, chain_length, seed, care_fraction=0.02):
    rng = np.random.default_rng(seed)
    cubes = []
    for _ in range(patterns):
        care = (rng.random((chain_length, chain_count)) < care_fraction).astype(np.uint8)
        value = rng.integers(0, 2, (chain_length, chain_count), dtype=np.uint8) & care
        cubes.append(CubePattern(care=care, value=value))
    return cubes


def cone_cubes(patterns, chain_count, chain_length, seed, care_fraction=0.02,
               width_chains=(8, 64), height_slices=(4, 32), density=(0.10, 0.40)):
    rng = np.random.default_rng(seed)
    cubes = []
    target = care_fraction * chain_count * chain_length
    for _ in range(patterns):
        care = np.zeros((chain_length, chain_count), dtype=bool)
        while care.sum() < target:
            width = min(int(rng.integers(width_chains[0], width_chains[1] + 1)), chain_count)
            height = min(int(rng.integers(height_slices[0], height_slices[1] + 1)), chain_length)
            local = rng.uniform(density[0], density[1])
            chain = int(rng.integers(0, chain_count - width + 1))
            row = int(rng.integers(0, chain_length - height + 1))
            care[row:row + height, chain:chain + width] |= rng.random((height, width)) < local
        care = care.astype(np.uint8)
        value = rng.integers(0, 2, (chain_length, chain_count), dtype=np.uint8) & care
        cubes.append(CubePattern(care=care, value=value))
    return cubes


def cube_set(name, patterns, chain_count, chain_length):
    params = parameters()[name]
    options = {k: v for k, v in params.items() if k != "seed"}
    generator = {"uniform": uniform_cubes, "cone": cone_cubes}[name]
    return generator(patterns, chain_count, chain_length, params["seed"], **options)


def seeds():
    params = parameters()
    return int(params["stream_seed"], 16), int(params["lbist_seed"], 16)
