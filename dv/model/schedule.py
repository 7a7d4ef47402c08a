from dataclasses import dataclass

from .lane import ISSUE_LATENCY


@dataclass(frozen=True)
class LaneTiming:
    macro: int
    start: int
    first_issue: int
    last_issue: int
    finish: int
    weight_return: int
    effective_weight: int
    length: int


def weight_return(finish, link_stages):
    return finish + 2 * link_stages + 3


def schedule(plans, budget, link_stages, strict=False):
    """Start cycles of every lane under the start rule, plans keyed by macro index. With
    strict, only the first pending macro in rank order may start (the power-up run)."""
    pending = sorted(plans, key=lambda index: (plans[index].macro.rank, index))
    started = []
    timings = {}
    cycle = 0
    while pending:
        free = budget - sum(weight for ret, weight in started if ret > cycle)
        chosen = None
        for index in pending:
            if min(plans[index].weight, budget) <= free:
                chosen = index
                break
            if strict:
                break

        if chosen is None:
            cycle = min(ret for ret, _ in started if ret > cycle)
            continue

        plan = plans[chosen]
        weight = min(plan.weight, budget)
        finish = plan.finish(cycle)
        ret = weight_return(finish, link_stages)
        timings[chosen] = LaneTiming(
            macro=chosen,
            start=cycle,
            first_issue=cycle + ISSUE_LATENCY,
            last_issue=plan.last_issue(cycle),
            finish=finish,
            weight_return=ret,
            effective_weight=weight,
            length=plan.length,
        )
        started.append((ret, weight))
        pending.remove(chosen)
        cycle += 1
    return timings


def run_end(timings):
    return max((t.weight_return for t in timings.values()), default=0)
