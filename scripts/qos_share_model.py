#!/usr/bin/env python3
"""Deficit round-robin at the memory ports under the loads of the weighted-share tests.

A busy host keeps 64 single-line reads outstanding and takes one request and one R beat a cycle.
A port grants one line a cycle, adds four lines times the weight at a host's turn and drops the
balance of a host with nothing queued, as the QoS section of the specification describes.
"""

import argparse
import collections
import random

OUTSTANDING = 64


def simulate(weights, ports, rready, rotate, seed, cycles, warm, front, latency, back):
    rng = random.Random(seed)
    hosts = len(weights)
    queues = [[collections.deque() for _ in range(hosts)] for _ in range(ports)]
    deficit = [[0] * hosts for _ in range(ports)]
    turn = [0] * ports
    outstanding = [0] * hosts
    next_port = [rng.randrange(ports) for _ in range(hosts)]
    arrivals = collections.defaultdict(list)
    returns = collections.defaultdict(list)
    waiting = [0] * hosts
    granted = [[0] * hosts for _ in range(ports)]

    for cycle in range(cycles):
        for host in range(hosts):
            if weights[host] > 0 and outstanding[host] < OUTSTANDING:
                outstanding[host] += 1
                port = next_port[host] if rotate else rng.randrange(ports)
                next_port[host] = (next_port[host] + 1) % ports
                arrivals[cycle + front].append((port, host))
        for port, host in arrivals.pop(cycle, []):
            queues[port][host].append(cycle)

        for port in range(ports):
            for _ in range(hosts + 1):
                host = turn[port]
                if queues[port][host] and deficit[port][host] > 0:
                    queues[port][host].popleft()
                    deficit[port][host] -= 1
                    if cycle >= warm:
                        granted[port][host] += 1
                    returns[cycle + 1 + latency + back].append(host)
                    break
                if not queues[port][host]:
                    deficit[port][host] = 0
                turn[port] = (host + 1) % hosts
                following = turn[port]
                if queues[port][following]:
                    deficit[port][following] += 4 * weights[following]

        for host in returns.pop(cycle, []):
            waiting[host] += 1
        for host in range(hosts):
            if waiting[host] and rng.random() < rready[host] / 100.0:
                waiting[host] -= 1
                outstanding[host] -= 1
    return granted


def worst_deviation(weights, ports, rready, held, rotate, seed, args):
    granted = simulate(weights, ports, rready, rotate, seed, args.cycles + args.warm, args.warm,
                       args.front, args.latency, args.back)
    queued = [h for h in range(len(weights)) if weights[h] > 0 and h not in held]
    weight_sum = sum(weights[h] for h in queued)
    worst = 0.0
    for port in range(ports):
        total = sum(granted[port][h] for h in queued)
        for host in queued:
            share = granted[port][host] / total
            worst = max(worst, abs(share * weight_sum / weights[host] - 1.0))
    return worst


def cases():
    mixed = [1, 1, 2, 2, 3, 4, 1, 1, 2, 2, 3, 4, 1, 2, 3, 4]
    slow = [100] * 16
    slow[0], slow[5], slow[13] = 30, 10, 50
    every = [1] * 16
    every[2], every[7], every[13] = 2, 3, 4
    return [
        ("qos_weight_reads small 1:2:3:4", [1, 2, 3, 4], 2, None, ()),
        ("qos_weight_reads small 2:1:1:1", [2, 1, 1, 1], 2, None, ()),
        ("qos_weight_reads small 2:2:1, host 3 idle", [2, 2, 1, 0], 2, None, ()),
        ("qos_weight_reads large 1:2 repeated", [1, 2] * 8, 8, None, ()),
        ("qos_weight_reads large 1:1:2:2 repeated", [1, 1, 2, 2] * 4, 8, None, ()),
        ("qos_weight_reads large hosts 0 to 11", [1] * 12 + [0] * 4, 8, None, ()),
        ("qos_weight_writes small 1:1:2:2", [1, 1, 2, 2], 2, None, ()),
        ("qos_weight_writes small 2:1:1:1", [2, 1, 1, 1], 2, None, ()),
        ("qos_weight_writes large", mixed, 2, None, ()),
        ("qos_weight_rready small", [3, 1, 1, 2], 2, [40, 60, 100, 100], (0,)),
        ("qos_weight_rready large", mixed, 2, slow, (5,)),
        ("qos_weight_ports small 2:1:1:1", [2, 1, 1, 1], 2, None, ()),
        ("qos_weight_ports small 1:2:1:2", [1, 2, 1, 2], 2, None, ()),
        ("qos_weight_ports large every host", every, 2, None, ()),
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--cycles", type=int, default=10000)
    parser.add_argument("--warm", type=int, default=2000)
    parser.add_argument("--front", type=int, default=7, help="cycles from request to port queue")
    parser.add_argument("--latency", type=int, default=20, help="memory latency in cycles")
    parser.add_argument("--back", type=int, default=4, help="cycles from R at memory to the host")
    args = parser.parse_args()

    print(f"{'case':44} {'in turn':>8} {'random':>8}")
    for name, weights, ports, rready, held in cases():
        rready = rready or [100] * len(weights)
        figures = []
        for rotate in (True, False):
            figures.append(max(
                worst_deviation(weights, ports, rready, held, rotate, seed, args)
                for seed in range(1, args.seeds + 1)))
        print(f"{name:44} {100 * figures[0]:7.2f}% {100 * figures[1]:7.2f}%")


if __name__ == "__main__":
    main()
