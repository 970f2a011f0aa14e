#!/usr/bin/env python3
"""Merge the equal per-instance modules that read_slang --keep-hierarchy writes.

Usage: merge_modules.py IN.il OUT.il [SUMMARY.txt]
"""

import collections
import hashlib
import re
import sys

MODULE_RE = re.compile(r"^module (\S+)$")
CELL_RE = re.compile(r"^(  cell )(\S+)( .*)$")


def parse(text):
    """Split RTLIL into a header and (name, attributes, body) per module."""
    header = []
    modules = []
    attributes = []
    lines = text.split("\n")
    index = 0
    while index < len(lines):
        line = lines[index]
        match = MODULE_RE.match(line)
        if match:
            body = []
            index += 1
            while lines[index] != "end":
                body.append(lines[index])
                index += 1
            modules.append([match.group(1), attributes, body])
            attributes = []
        elif line.startswith("attribute "):
            attributes.append(line)
        elif line.strip():
            if attributes:
                raise SystemExit(f"merge_modules: attribute before '{line}'")
            header.append(line)
        index += 1
    if attributes:
        raise SystemExit("merge_modules: attribute at end of file")
    return header, modules


def retype(body, mapping):
    out = []
    for line in body:
        match = CELL_RE.match(line)
        if match and match.group(2) in mapping:
            line = match.group(1) + mapping[match.group(2)] + match.group(3)
        out.append(line)
    return out


def base_name(name):
    return name.split("$", 1)[0]


def main():
    if len(sys.argv) not in (3, 4):
        raise SystemExit(__doc__.strip().split("\n")[-1])
    with open(sys.argv[1]) as handle:
        header, modules = parse(handle.read())
    names = [module[0] for module in modules]
    if len(set(names)) != len(names):
        raise SystemExit("merge_modules: a module name repeats")
    instances = {name: name for name in names if "$" in name}

    # Merge equal modules of one base. A parent can only match another once
    # its children have been merged, so we repeat until nothing changes.
    mapping = {}
    while True:
        groups = collections.OrderedDict()
        for name, attributes, body in modules:
            if name not in instances or name in mapping:
                continue
            text = "\n".join(attributes + retype(body, mapping))
            key = (base_name(name), hashlib.sha256(text.encode()).hexdigest())
            groups.setdefault(key, []).append(name)
        merged = 0
        for group in groups.values():
            for name in group[1:]:
                mapping[name] = group[0]
                merged += 1
        if not merged:
            break
        for name in mapping:
            while mapping[name] in mapping:
                mapping[name] = mapping[mapping[name]]

    # Plain names, base_netlist or base_netlist_N for a base with variants
    variants = collections.OrderedDict()
    for name in names:
        if name in instances and name not in mapping:
            variants.setdefault(base_name(name), []).append(name)
    rename = {}
    for base, group in variants.items():
        plain = base.lstrip("\\") + "_netlist"
        for number, name in enumerate(group):
            new = plain if len(group) == 1 else f"{plain}_{number}"
            rename[name] = "\\" + new
            if new.replace("\\", "") in (n.lstrip("\\") for n in names):
                raise SystemExit(f"merge_modules: {new} is already a module")
    final = {name: rename[mapping.get(name, name)] for name in instances}

    # Write the survivors with their new names and cell types
    out = list(header)
    for name, attributes, body in modules:
        if name in mapping:
            continue
        out.extend(attributes)
        out.append(f"module {final.get(name, name)}")
        out.extend(retype(body, final))
        out.append("end")
    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(out) + "\n")

    # Which instance modules became which
    users = collections.Counter(final.values())
    summary = [f"{len(instances)} instance modules merged into {len(rename)}"]
    for new in sorted(users):
        summary.append(f"{users[new]:5d} {new.lstrip(chr(92))}")
    if len(sys.argv) == 4:
        with open(sys.argv[3], "w") as handle:
            handle.write("\n".join(summary) + "\n")
    print(summary[0])


if __name__ == "__main__":
    main()
