"""Best fair speedup over the reference search space of the controller quality target."""

from dataclasses import dataclass
from itertools import combinations

from .pctl_model import (MAX_ROUND, ONE, SIXTEENTHS, THR_MAX, WORD_MAX, divide, plan_with,
                         score_round)


@dataclass
class Best:
    fair_speedup: int
    qos: int
    description: str


def qos_figure(qos):
    return 20 * qos >= -ONE


def round_shapes():
    """Every (M, N) of a held allocation, 1 <= N <= 8 and 1 <= M <= N."""
    return [(m, n) for n in range(1, MAX_ROUND + 1) for m in range(1, n + 1)]


def tenant_terms(tenant, m, n, sharing_thr):
    """Reciprocal and slowdown of one tenant for each allocation 0 to 16."""
    terms = []
    for a in range(SIXTEENTHS + 1):
        summed = m * tenant.thr[a] + (n - m) * sharing_thr
        if tenant.baseline == 0:
            speedup = ONE
        else:
            speedup = min(THR_MAX, divide(summed << 16, n * tenant.baseline))
        terms.append((divide(1 << 32, speedup), min(0, speedup - ONE)))
    return terms


def pareto(points):
    """Points (R, QoS, allocation) that no other point beats in both R and QoS."""
    points.sort(key=lambda point: (point[0], -point[1]))
    kept = []
    best_qos = None
    for point in points:
        if best_qos is None or point[1] > best_qos:
            kept.append(point)
            best_qos = point[1]
    return kept


def best_held_allocation(tenants, m, n, sharing, constrained):
    """Least summed reciprocal over every allocation of the 16 sixteenths.

    A dynamic programme over tenants keeps, for each number of sixteenths
    handed out so far, the points that no other point beats in both summed
    reciprocal and summed slowdown. Both sums only add terms of later
    tenants, so a beaten point cannot lead to a better schedule and the
    search stays exhaustive. Slowdowns only fall, so with the QoS figure a
    point that already misses it is dropped.
    """
    count = len(tenants)
    frontier = {0: [(0, 0, ())]}
    for index, tenant in enumerate(tenants):
        terms = tenant_terms(tenant, m, n, tenant.thr[sharing[index]])
        last = index == count - 1
        grown = {}
        for used, points in frontier.items():
            low = SIXTEENTHS - used if last else 0
            for a in range(low, SIXTEENTHS - used + 1):
                reciprocal, slowdown = terms[a]
                bucket = grown.setdefault(used + a, [])
                for total, qos, allocation in points:
                    if constrained and not qos_figure(qos + slowdown):
                        continue
                    bucket.append((total + reciprocal, qos + slowdown, allocation + (a,)))
        frontier = {used: pareto(points) if constrained else [min(points)]
                    for used, points in grown.items() if points}
    return frontier.get(SIXTEENTHS, [])


def fair_from_sum(count, total):
    return divide(count << 32, min(WORD_MAX, total))


def search(tenants, sharing, qos_limit, thrashing_sets=None):
    """Best schedule of the space, with and without the QoS figure.

    Returns (best meeting the QoS figure, best without it), each a Best.
    """
    count = len(tenants)
    best = {True: None, False: None}

    def offer(fair, qos, description):
        for constrained in (True, False):
            if constrained and not qos_figure(qos):
                continue
            current = best[constrained]
            if current is None or fair > current.fair_speedup:
                best[constrained] = Best(fair, qos, description)

    # Pure sharing
    score = score_round(tenants, [], 1, sharing)
    offer(score.fair_speedup, score.qos, "sharing")

    # One allocation held for M of N epochs
    for m, n in round_shapes():
        for constrained in (True, False):
            for total, qos, allocation in best_held_allocation(tenants, m, n, sharing, constrained):
                offer(fair_from_sum(count, total), qos, "%s for %d of %d" % (list(allocation), m, n))

    # Controller rounds for every thrashing set
    if thrashing_sets is None:
        movable = [t for t, tenant in enumerate(tenants) if not tenant.supplier]
        thrashing_sets = [list(chosen) for size in range(len(movable) + 1)
                          for chosen in combinations(movable, size)]
    for thrashing in thrashing_sets:
        _, _, _, _, scored = plan_with(tenants, thrashing, sharing, qos_limit)
        for candidate, score in scored:
            offer(score.fair_speedup, score.qos, "round of %s: %s, %d sharing" % (
                thrashing, candidate.partitions, candidate.sharing))
    return best[True], best[False]


def brute_force(tenants, sharing):
    """Literal enumeration of the held allocations and pure sharing, for small cases."""
    best = {True: 0, False: 0}

    def allocations(left, slots):
        if slots == 1:
            yield (left,)
            return
        for a in range(left + 1):
            for rest in allocations(left - a, slots - 1):
                yield (a,) + rest

    results = [score_round(tenants, [], 1, sharing)]
    for allocation in allocations(SIXTEENTHS, len(tenants)):
        for m, n in round_shapes():
            results.append(score_round(tenants, [list(allocation)] * m, n - m, sharing))
    for score in results:
        best[False] = max(best[False], score.fair_speedup)
        if qos_figure(score.qos):
            best[True] = max(best[True], score.fair_speedup)
    return best[True], best[False]
