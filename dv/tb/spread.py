"""Measured member shares of weighted groups against their weights, from the resolved results of a test."""

import math

from model.omodel import ecmp


def exact_shares(group):
    """Each member's share over all 65,536 mixed hash values, by the slot rule."""
    counts = ecmp.slot_counts(group.size)
    shares = {}
    for offset, index in enumerate(group.slots):
        shares[index] = shares.get(index, 0) + counts[offset] / ecmp.HASH_VALUES
    return shares


def spread_lines(scoreboard, planner, skip=(), most=8, least=200):
    """Report lines for the groups with the most resolved results (at least least of them), leaving out the
    groups in skip (changed during the test): per member its weight share w / n, its exact share over all hash
    values and its measured share, with the deviation in standard errors of the measured share."""
    ranked = sorted(((sum(counts.values()), number) for number, counts in scoreboard.members.items()
                     if number in planner.groups and number not in skip), reverse=True)
    lines = []
    worst = 0.0
    members = 0
    for total, number in ranked[:most]:
        if total < least:
            break
        group = planner.groups[number]
        counts = scoreboard.members[number]
        exact = exact_shares(group)
        weights = {}
        for index in group.slots:
            weights[index] = weights.get(index, 0) + 1
        parts = []
        for index, weight in sorted(weights.items(), key=lambda item: -item[1])[:6]:
            share = exact[index]
            measured = counts.get(index, 0) / total
            error = math.sqrt(share * (1 - share) / total) if 0 < share < 1 else 0.0
            deviation = (measured - share) / error if error else 0.0
            worst = max(worst, abs(deviation))
            members += 1
            parts.append(f"{index:#07x} w {weight}/{group.size} = {weight / group.size:.4f} exact {share:.4f} "
                         f"measured {measured:.4f} ({deviation:+.1f} se)")
        strays = sorted(set(counts) - set(weights))
        more = f", {len(weights) - len(parts)} more members" if len(weights) > len(parts) else ""
        lines.append(f"spread: group {number} size {group.size}, {total} resolved results: " + "; ".join(parts)
                     + more + (f"; indices outside the group {strays}" if strays else ""))
    lines.append(f"spread: {len(lines)} groups reported, {members} members, largest deviation {worst:.1f} standard "
                 "errors of the measured share")
    return lines
