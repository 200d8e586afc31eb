# =============================================================================
# rebalance.py : count pass, targets and rewrite passes of a group
# =============================================================================

# A bucket list holds one member next hop per bucket, or None when empty


class RebalanceError(AssertionError):
    pass


def count_pass(buckets):
    """Working set as [member, count] in the order each member is first seen."""
    working = []
    index = {}
    for member in buckets:
        if member is None:
            continue
        position = index.get(member)
        if position is None:
            index[member] = len(working)
            working.append([member, 1])
        else:
            working[position][1] += 1
    return working


def survivor_targets(counts, survivors, quotient, remainder):
    """Targets of the members that remain: the r largest counts get q + 1, lower index first."""
    ranked = sorted(survivors, key=lambda position: (-counts[position], position))
    targets = {position: quotient for position in survivors}
    for position in ranked[:remainder]:
        targets[position] = quotient + 1
    return targets


def plan_targets(counts, buckets, removed=None, added=False):
    """Targets of every working-set index after the change, with q and r.

    With added, the new member takes the index after the last.
    """
    size = len(counts)
    members_after = size + int(added) - int(removed is not None)
    if members_after < 1:
        return [0] * size, 0, 0
    quotient, remainder = divmod(buckets, members_after)
    survivors = [position for position in range(size) if position != removed]
    chosen = survivor_targets(counts, survivors, quotient, remainder)
    targets = [chosen.get(position, 0) for position in range(size)]
    if added:
        targets.append(quotient)
    return targets, quotient, remainder


# -----------------------------------------------------------------------------
# Rewrite passes
# -----------------------------------------------------------------------------


class Rewrite:
    """Result of one rewrite pass: new buckets, written indexes and the plan."""

    def __init__(self, buckets, written, working, targets):
        self.buckets = buckets
        self.written = written
        self.working = working
        self.targets = targets


def add_member(buckets, member):
    working = count_pass(buckets)
    counts = [count for _, count in working]
    members = [entry for entry, _ in working]
    targets, quotient, _ = plan_targets(counts, len(buckets), added=True)
    counts.append(0)
    members.append(member)
    new = len(members) - 1
    position = {entry: index for index, entry in enumerate(members)}

    result = list(buckets)
    written = []
    for bucket, holder in enumerate(buckets):
        if counts[new] >= quotient:
            break
        if holder is not None:
            index = position[holder]
            if counts[index] <= targets[index]:
                continue
            counts[index] -= 1
        result[bucket] = member
        written.append(bucket)
        counts[new] += 1
    _check_counts(counts, targets, "add")
    return Rewrite(result, written, working, targets)


def remove_member(buckets, member):
    working = count_pass(buckets)
    counts = [count for _, count in working]
    members = [entry for entry, _ in working]
    removed = members.index(member)
    if len(members) == 1:
        written = [bucket for bucket, holder in enumerate(buckets) if holder is not None]
        return Rewrite([None] * len(buckets), written, working, [0])

    targets, _, _ = plan_targets(counts, len(buckets), removed=removed)
    result = list(buckets)
    written = []
    for bucket, holder in enumerate(buckets):
        if holder != member:
            continue
        receiver = next((index for index in range(len(members)) if counts[index] < targets[index]), None)
        if receiver is None:
            raise RebalanceError(f"remove: bucket {bucket} of member {member} finds no receiver")
        result[bucket] = members[receiver]
        written.append(bucket)
        counts[receiver] += 1
        counts[removed] -= 1
    _check_counts(counts, targets, "remove")
    return Rewrite(result, written, working, targets)


def replace_member(buckets, member, new_member):
    working = count_pass(buckets)
    result = list(buckets)
    written = []
    for bucket, holder in enumerate(buckets):
        if holder == member:
            result[bucket] = new_member
            written.append(bucket)
    return Rewrite(result, written, working, [count for _, count in working])


def _check_counts(counts, targets, name):
    if counts != targets:
        raise RebalanceError(f"{name}: counts {counts} differ from targets {targets} after the pass")


def minimum_writes(opcode_name, buckets, working, member):
    """Buckets a change must write at least."""
    if opcode_name == "add":
        return len(buckets) // (len(working) + 1)
    return next(count for entry, count in working if entry == member)
