#!/usr/bin/env python3
# =============================================================================
# dmg_branches.py : generate branches reached by elaborated builds
# =============================================================================
"""Compares the generate blocks and instances that builds reach, from the
AST that slang writes with --ast-json. Loop iterations are merged, so two
builds match when every module reaches the same named branches, whatever
the loop counts and widths."""

import argparse
import json
import sys


def reached(path):
    """Set of MODULE:SCOPE entries, one for each generate block taken and
    each instance, and SCOPE EMPTY for a generate loop of no iteration."""
    with open(path) as handle:
        design = json.load(handle)["design"]
    found = set()

    def body(instance_body, module):
        def walk(members, scope):
            for member in members or []:
                if not isinstance(member, dict):
                    continue
                kind = member.get("kind")
                if kind == "GenerateBlock":
                    if member.get("isUninstantiated"):
                        continue
                    if member.get("branchKind") == "LoopIteration":
                        name = "[]"
                    else:
                        name = member.get("name") or f"#{member.get('constructIndex')}"
                    found.add(f"{module}:{scope}.{name}")
                    walk(member.get("members"), f"{scope}.{name}")
                elif kind == "GenerateBlockArray":
                    name = f"{scope}.{member.get('name', '')}"
                    if not member.get("members"):
                        found.add(f"{module}:{name} EMPTY")
                    walk(member.get("members"), name)
                elif kind == "InstanceArray":
                    walk(member.get("members"), f"{scope}.{member.get('name', '')}[]")
                elif kind == "Instance":
                    # A body equal to one already written is given by its
                    # address and definition name only
                    child = member.get("body")
                    if isinstance(child, dict):
                        found.add(f"{module}:{scope} -> {child.get('name')}")
                        body(child, child.get("name"))
                    else:
                        found.add(f"{module}:{scope} -> {str(child).split()[-1]}")

        walk(instance_body.get("members"), "")

    for member in design.get("members", []):
        if isinstance(member, dict) and member.get("kind") == "Instance":
            body(member["body"], member["body"]["name"])
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+", metavar="NAME=AST.json")
    args = parser.parse_args()
    sets = {}
    for item in args.builds:
        name, _, path = item.partition("=")
        sets[name] = reached(path)
        print(f"{name}: {len(sets[name])} blocks and instances")

    # Builds with equal sets form one group
    groups = []
    for name, found in sets.items():
        for group in groups:
            if sets[group[0]] == found:
                group.append(name)
                break
        else:
            groups.append([name])
    for group in groups:
        print("same branches: " + " ".join(group))
    for index, group in enumerate(groups):
        for other in groups[index + 1:]:
            first, second = sets[group[0]], sets[other[0]]
            print(f"{group[0]} and {other[0]} differ:")
            for entry in sorted(first - second):
                print(f"  only {group[0]}: {entry}")
            for entry in sorted(second - first):
                print(f"  only {other[0]}: {entry}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
