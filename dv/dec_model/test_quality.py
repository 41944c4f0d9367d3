"""Logical failure rate against minimum-weight matching."""

import numpy as np
import pymatching
import pytest

from .drive import feed, program
from .geometry import Geometry, parity
from .noise import make_noise_session
from .session import DecBuild, DecoderModel

SESSIONS = 300

# Bound fixed before any rate was seen: the model may fail at most twice as often
# as matching, plus three percentage points for the spread of 300 sessions.
FACTOR = 2.0
SLACK = 0.03


def basis_rows(geom, noise):
    """Detector rows of the basis type, worked out from section 6 of the notes."""
    basis = noise.basis
    stabs = geom.n_stab
    rows = []
    previous = [0] * stabs
    for r in range(noise.n_rounds):
        bits = noise.anc[r][basis]
        rows.append([bits[k] ^ previous[k] for k in range(stabs)])
        previous = bits
    data = sum(bit << q for q, bit in enumerate(noise.data))
    rows.append([parity(data & geom.support_mask[basis][k]) ^ previous[k] for k in range(stabs)])
    return rows


def matching_graph(geom, basis, n_rows):
    graph = pymatching.Matching()
    stabs = geom.n_stab
    logical = set(geom.logical[basis])
    for r in range(n_rows):
        for q in range(geom.n_data):
            holders = [k for k in range(stabs) if q in geom.support[basis][k]]
            faults = {0} if q in logical else set()
            if len(holders) == 2:
                graph.add_edge(r * stabs + holders[0], r * stabs + holders[1], fault_ids=faults)
            else:
                graph.add_boundary_edge(r * stabs + holders[0], fault_ids=faults,
                                        merge_strategy="smallest-weight")
        if r + 1 < n_rows:
            for k in range(stabs):
                graph.add_edge(r * stabs + k, (r + 1) * stabs + k)
    return graph


@pytest.mark.parametrize("d,n_src", [(3, 5), (5, 7)])
@pytest.mark.parametrize("p", [0.01, 0.03])
@pytest.mark.parametrize("basis", [0, 1])
def test_failure_rate_against_matching(d, n_src, p, basis):
    geom = Geometry(d)
    model = DecoderModel(DecBuild(d, n_src, 16))
    n_rounds = 3 * d
    rng = np.random.default_rng([d, int(p * 1000), basis])
    graph = matching_graph(geom, basis, n_rounds + 1)
    syndromes, truths, data_parities = [], [], []
    model_failures = 0
    cycle = 0
    for _ in range(SESSIONS):
        noise = make_noise_session(geom, basis, n_rounds, p, rng)
        cycle = program(model, noise, cycle)
        session = model.sessions()[-1]
        cycle = feed(model, noise, cycle)
        end = model.end_record(session)
        assert end is not None and end.outcome_valid
        model_failures += end.outcome != noise.true_logical
        syndromes.append(np.array(basis_rows(geom, noise), dtype=np.uint8).ravel())
        truths.append(noise.true_logical)
        data_parities.append(parity(sum(b << q for q, b in enumerate(noise.data))
                                    & geom.logical_mask[basis]))

    # Matching on the same detector rows
    predicted = graph.decode_batch(np.array(syndromes))[:, 0]
    matching_failures = int(np.sum((np.array(data_parities) ^ predicted) != np.array(truths)))
    model_rate = model_failures / SESSIONS
    matching_rate = matching_failures / SESSIONS
    print(f"D={d} p={p} basis={basis} rounds={n_rounds}: model {model_rate:.3f}, "
          f"matching {matching_rate:.3f} over {SESSIONS} sessions")
    assert model_rate <= FACTOR * matching_rate + SLACK
