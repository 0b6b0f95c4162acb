#!/usr/bin/env python3
"""Writes gdt_tree_table.svh, the invalidation tree tables of gdt_pkg.

Every message runs between a leaf and the engine at the root, so the pairing
method of "A Binary Tree Based Methodology for Designing an ASNOC" (section
3.3) reduces to Huffman's rule: join the two groups with the least expected
traffic, and a joined group carries their sum. On a tie a leaf goes before a
joined group, then the lower number goes first.
"""
import sys

MAX_LEAVES = 10
MAX_SWITCHES = MAX_LEAVES - 1
COUNT_WIDTH = 4

# Expected flits per fence, split into down (scope) and up (acknowledgment).
# The fabric leaf also carries remote requests and their answers, which we
# count as two more flits each way.
def traffic(cores, slices):
    leaves = []
    for c in range(cores):
        leaves.append((f"core{c}", 1, 1))
    for s in range(slices):
        leaves.append((f"slice{s}", 1, 1))
    leaves.append(("walker", 1, 1))
    leaves.append(("fabric", 3, 3))
    return leaves


def build(leaves):
    # node: (weight, is_leaf, order, id); switches are numbered from the root
    pool = [(down + up, 0, i, ("leaf", i)) for i, (_, down, up) in enumerate(leaves)]
    joins = []
    serial = len(leaves)
    while len(pool) > 1:
        pool.sort(key=lambda n: (n[0], n[1], n[2]))
        a, b = pool[0], pool[1]
        joins.append((a, b))
        pool = pool[2:] + [(a[0] + b[0], 1, serial, ("join", len(joins) - 1))]
        serial += 1
    # number switches breadth first from the root
    order = []
    queue = [len(joins) - 1]
    while queue:
        j = queue.pop(0)
        order.append(j)
        for child in joins[j]:
            if child[3][0] == "join":
                queue.append(child[3][1])
    number = {j: k for k, j in enumerate(order)}
    return joins, order, number


def subtree(joins, node):
    if node[3][0] == "leaf":
        return [node[3][1]]
    a, b = joins[node[3][1]]
    return subtree(joins, a) + subtree(joins, b)


def table(name, leaves):
    joins, order, number = build(leaves)
    down = {i: d for i, (_, d, _) in enumerate(leaves)}
    up = {i: u for i, (_, _, u) in enumerate(leaves)}
    rows = {k: [] for k in ("left_node", "right_node", "left_leaves", "right_leaves",
                            "ratio_parent", "ratio_left", "ratio_right",
                            "load_parent_out", "load_left_out", "load_right_out")}
    depth = [0] * MAX_LEAVES
    steps = []

    def node_id(node):
        if node[3][0] == "leaf":
            return node[3][1]
        return MAX_LEAVES + number[node[3][1]]

    def load(x, y):
        # the reference paper's counter: ceil(larger / smaller) of the two
        # input ratios that meet at an output, within the register width
        value = -(-max(x, y) // min(x, y))
        assert value < (1 << COUNT_WIDTH), "counter load does not fit"
        return value

    for s in range(MAX_SWITCHES):
        if s >= len(order):
            for k in rows:
                rows[k].append(0)
            continue
        a, b = joins[order[s]]
        la, lb = subtree(joins, a), subtree(joins, b)
        up_l = sum(up[i] for i in la)
        up_r = sum(up[i] for i in lb)
        dn = sum(down[i] for i in la + lb)
        rows["left_node"].append(node_id(a))
        rows["right_node"].append(node_id(b))
        rows["left_leaves"].append(sum(1 << i for i in la))
        rows["right_leaves"].append(sum(1 << i for i in lb))
        rows["ratio_parent"].append(dn)
        rows["ratio_left"].append(up_l)
        rows["ratio_right"].append(up_r)
        rows["load_parent_out"].append(load(up_l, up_r))
        rows["load_left_out"].append(load(dn, up_r))
        rows["load_right_out"].append(load(dn, up_l))
    for j, (a, b) in enumerate(joins):
        steps.append(f"  //   step {j + 1}: join {describe(leaves, joins, a)} ({a[0]}) and "
                     f"{describe(leaves, joins, b)} ({b[0]}) into switch {number[j]} ({a[0] + b[0]})")
    def walk(node, d):
        if node[3][0] == "leaf":
            depth[node[3][1]] = d
            return
        a, b = joins[node[3][1]]
        walk(a, d + 1)
        walk(b, d + 1)
    root = (0, 1, 0, ("join", len(joins) - 1))
    walk(root, 0)

    out = [f"  // {name}: " + ", ".join(f"{n} {d + u}" for n, d, u in leaves)]
    out += steps
    out.append(f"  localparam tree_table_t {name} = '{{")
    fields = []
    for k, vals in rows.items():
        width = "NodeIdWidth" if k.endswith("node") else (
            "MaxLeaves" if k.endswith("leaves") else (
                "RatioWidth" if k.startswith("ratio") else "CountWidth"))
        items = ", ".join(f"{width}'({v})" for v in reversed(vals))
        fields.append(f"    {k}: {{{items}}}")
    items = ", ".join(f"4'({v})" for v in reversed(depth))
    fields.append(f"    leaf_depth: {{{items}}}")
    out.append(",\n".join(fields))
    out.append("  };")
    return "\n".join(out)


def describe(leaves, joins, node):
    return "+".join(leaves[i][0] for i in subtree(joins, node))


def main():
    text = ["  // Generated by gen_tree_table.py from the expected invalidation traffic.",
            "  // Do not edit; run the script and commit both files.",
            "  // Arrays are indexed by switch number (switch 0 is the root) or leaf.",
            table("ReleaseTree", traffic(4, 4)),
            "",
            table("FormalTree", traffic(2, 1)),
            ""]
    path = sys.argv[1] if len(sys.argv) > 1 else "gdt_tree_table.svh"
    with open(path, "w") as f:
        f.write("\n".join(text))


if __name__ == "__main__":
    main()
