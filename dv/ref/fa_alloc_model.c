/* Cycle model of the two-stage allocator under the saturation traffic */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { EAST, WEST, NORTH, SOUTH, LOCAL, PORTS };

#define VCS 3
#define SPIKE_VCS 2
#define POOL 8
#define SLOTS (VCS * POOL)
#define MAX_BANKS 2
#define CREDITS 8
#define CREDIT_DELAY 3
#define EJECT_DEPTH 4
#define WARMUP 500
#define TARGET 75.0
#define URGENT_AFTER 8
#define REQUESTERS (PORTS * MAX_BANKS)
#define PAIRS (PORTS * VCS)
#define ENTRIES (MAX_BANKS * VCS)

static long window = 2500;
static int single_flow;

static const char *const port_names[PORTS] = {"east", "west", "north", "south", "local"};

/* Destinations and weights of router.saturation */
static const int routes[PORTS][3] = {
    {WEST, NORTH, SOUTH}, {EAST, NORTH, SOUTH}, {SOUTH, LOCAL, -1}, {NORTH, LOCAL, -1}, {EAST, WEST, -1},
};
static const int weights[PORTS][3] = {{2, 1, 1}, {2, 1, 1}, {1, 1, 0}, {1, 1, 0}, {1, 1, 0}};

struct form {
    const char *name;
    int banks;
    int ideal;
    /* Rules of design review P6 and P7: a nominated slot stays a candidate and
     * an output ignores the slot it granted last cycle, and the first bank swaps
     * when it is granted an output it took from the other bank */
    int review;
    /* Least-recently-used arbiters in both stages, holds per bank and group,
     * and owed requesters at the outputs */
    int arbiters;
};

struct slot {
    int busy;
    int vc;
    unsigned pending;
    int out_vc[PORTS];
    long routed;
};

struct nomination {
    int valid;
    int slot;
    int output;
    int vc;
    int repeat;
    int urgent;
    unsigned outputs;
    int first;
    unsigned blocked;
    /* Outputs for which the nominated slot is held */
    unsigned held;
};

struct input {
    struct slot slot[SLOTS];
    int upstream[VCS];
    int owed[VCS];
    int pulse[VCS];
    int arrival;
    int arrival_vc;
    int arrival_out;
    int first_bank;
    int misses[MAX_BANKS];
    unsigned urgent_output[MAX_BANKS];
    int output_pointer[MAX_BANKS];
    /* The review rules keep a VC pointer per output and a slot pointer per
     * output and VC, the earlier forms one slot pointer per output (VC 0) */
    int slot_pointer[MAX_BANKS][PORTS][VCS];
    int slot_hold[MAX_BANKS][PORTS][VCS];
    int vc_pointer[MAX_BANKS][PORTS];
    struct nomination nominated[MAX_BANKS];
    /* Arbiter forms: above[a][b] is set when a is above b. Each bank has one
     * arbiter over its (output, group) pairs, and each output one over the
     * (bank, group) entries of both banks that settles a clash of the banks */
    unsigned char pair_above[MAX_BANKS][PAIRS][PAIRS];
    unsigned char bank_above[PORTS][ENTRIES][ENTRIES];
    /* Held slot plus one per bank, output and group, 0 when none */
    int held[MAX_BANKS][PORTS][VCS];
    /* Keeps of the outputs per bank, one bit per (output, group) pair */
    unsigned keep[MAX_BANKS];
    /* Pairs passed over by a first pair, until their own nomination */
    unsigned passed[MAX_BANKS];
};

struct output {
    int credit[VCS];
    long due[VCS][CREDITS];
    int due_head[VCS];
    int due_count[VCS];
    int vc_pointer;
    int input_pointer[VCS];
    int ejecting;
    long busy;
    int last_input;
    int last_slot;
    /* Owed requesters per group, and the cycle each one was set in */
    unsigned owed_by[VCS];
    long owed_since[VCS][REQUESTERS];
    unsigned char group_above[VCS][VCS];
    unsigned char requester_above[VCS][REQUESTERS][REQUESTERS];
};

struct grant {
    int input;
    int bank;
};

struct sim {
    long cycle;
    const struct form *form;
    uint64_t rng;
    struct input in[PORTS];
    struct output out[PORTS];
    long sent;
    long departed;
};

static uint64_t next_random(struct sim *sim)
{
    uint64_t z = (sim->rng += 0x9E3779B97F4A7C15ULL);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static int pick(struct sim *sim, int range)
{
    return (int)(next_random(sim) % (uint64_t)range);
}

static int bank_of(const struct sim *sim, int slot)
{
    return sim->form->banks == 2 ? slot & 1 : 0;
}

/* VC that a slot's branch takes at an output, its pool at the local output */
static int vc_class(const struct input *in, int slot, int output)
{
    return output == LOCAL ? in->slot[slot].vc : in->slot[slot].out_vc[output];
}

/* Tile (1, 1) of a 4 by 4 torus has no dateline, so straight on keeps the VC and a turn takes VC0 */
static int output_vc(int input, int output, int vc)
{
    if (output == LOCAL || input == LOCAL)
        return 0;
    if ((input == EAST && output == WEST) || (input == WEST && output == EAST) ||
        (input == NORTH && output == SOUTH) || (input == SOUTH && output == NORTH))
        return vc;
    return 0;
}

static int has_room(const struct output *out, int output, int vc)
{
    if (output == LOCAL)
        return out->ejecting < EJECT_DEPTH;
    return out->credit[vc] > 0;
}

/* Group of a branch: its VC at a torus output, one spike group at the local output */
static int group_of(const struct input *in, int slot, int output)
{
    return output == LOCAL ? 0 : in->slot[slot].out_vc[output];
}

static void arbiter_reset(unsigned char *above, int n)
{
    for (int a = 0; a < n; a++)
        for (int b = 0; b < n; b++)
            above[a * n + b] = a < b;
}

/* The requester that asks and has no asking requester above it */
static int arbiter_pick(const unsigned char *above, int n, unsigned request)
{
    for (int a = 0; a < n; a++) {
        int beaten = 0;

        if (!(request & (1u << a)))
            continue;
        for (int b = 0; b < n; b++)
            beaten |= b != a && (request & (1u << b)) && above[b * n + a];
        if (!beaten)
            return a;
    }
    return -1;
}

static void arbiter_move(unsigned char *above, int n, int winner)
{
    for (int k = 0; k < n; k++) {
        if (k == winner)
            continue;
        above[winner * n + k] = 0;
        above[k * n + winner] = 1;
    }
}

static int held_slot(const struct input *in, int bank, int output, int group)
{
    return in->held[bank][output][group] - 1;
}

static int first_from(unsigned outputs, int pointer)
{
    for (int k = 0; k < PORTS; k++) {
        int o = (pointer + k) % PORTS;

        if (outputs & (1u << o))
            return o;
    }
    return -1;
}

static int was_nominated(const struct input *in, int slot)
{
    for (int bank = 0; bank < MAX_BANKS; bank++)
        if (in->nominated[bank].valid && in->nominated[bank].slot == slot)
            return 1;
    return 0;
}

/*
 * Spike groups in which a bank's sibling is owed and above it, from the owed
 * flags and orders as they stand before this cycle's grants. A flag set in the
 * last cycle counts although it blocks only from the next one, because the
 * input stage chooses now for the next cycle.
 */
static void output_keeps(struct sim *sim)
{
    for (int r = 0; r < REQUESTERS; r++) {
        int sibling = r ^ 1;
        unsigned keep = 0;

        for (int o = 0; o < PORTS; o++) {
            const struct output *out = &sim->out[o];
            int groups = o == LOCAL ? 1 : SPIKE_VCS;

            for (int g = 0; g < groups; g++)
                if ((out->owed_by[g] & (1u << sibling)) && out->requester_above[g][sibling][r])
                    keep |= 1u << (o * VCS + g);
        }
        sim->in[r / MAX_BANKS].keep[r % MAX_BANKS] = keep;
    }
}

/* Output stage with arbiters: a group, then a requester (input and bank) of that group */
static void output_stage_arbiters(struct sim *sim, struct grant grants[PORTS])
{
    output_keeps(sim);

    for (int o = 0; o < PORTS; o++) {
        struct output *out = &sim->out[o];
        unsigned ask[VCS] = {0, 0, 0};
        unsigned held_ask[VCS] = {0, 0, 0};
        unsigned reserve[VCS] = {0, 0, 0};
        unsigned grantable[VCS] = {0, 0, 0};
        unsigned groups = 0;
        int group;
        int requester;

        grants[o].input = -1;
        for (int i = 0; i < PORTS; i++) {
            const struct input *in = &sim->in[i];

            for (int bank = 0; bank < MAX_BANKS; bank++) {
                const struct nomination *nom = &in->nominated[bank];
                int r = i * MAX_BANKS + bank;

                int g;

                /*
                 * An owed requester keeps its group from the requesters below
                 * it from the second cycle on, when its held slot can ask
                 * again, until it is granted there
                 */
                for (g = 0; g < VCS; g++)
                    if ((out->owed_by[g] & (1u << r)) && out->owed_since[g][r] < sim->cycle - 1 &&
                        has_room(out, o, g))
                        reserve[g] |= 1u << r;
                if (!nom->valid || !(nom->outputs & (1u << o)))
                    continue;
                if (out->last_input == i && out->last_slot == nom->slot)
                    continue;
                g = group_of(in, nom->slot, o);
                if (nom->held & (1u << o))
                    held_ask[g] |= 1u << r;
                if (has_room(out, o, in->slot[nom->slot].out_vc[o]))
                    ask[g] |= 1u << r;
            }
        }

        for (int g = 0; g < VCS; g++) {
            for (int r = 0; r < REQUESTERS; r++) {
                int passed = 0;

                for (int q = 0; q < REQUESTERS; q++)
                    passed |= q != r && (reserve[g] & (1u << q)) && out->requester_above[g][q][r];
                if ((ask[g] & (1u << r)) && !passed)
                    grantable[g] |= 1u << r;
            }
            if (grantable[g])
                groups |= 1u << g;
        }

        out->last_input = -1;
        group = arbiter_pick(&out->group_above[0][0], VCS, groups);

        /* A held slot that finds no room, or whose group loses, makes its requester owed */
        for (int g = 0; g < VCS; g++) {
            for (int r = 0; r < REQUESTERS; r++) {
                int missed = !(ask[g] & (1u << r)) || ((grantable[g] & (1u << r)) && group != g);

                if ((held_ask[g] & (1u << r)) && missed && !(out->owed_by[g] & (1u << r))) {
                    out->owed_by[g] |= 1u << r;
                    out->owed_since[g][r] = sim->cycle;
                }
            }
        }
        if (group < 0)
            continue;
        requester = arbiter_pick(&out->requester_above[group][0][0], REQUESTERS, grantable[group]);
        arbiter_move(&out->group_above[0][0], VCS, group);
        out->owed_by[group] &= ~(1u << requester);
        arbiter_move(&out->requester_above[group][0][0], REQUESTERS, requester);
        grants[o].input = requester / MAX_BANKS;
        grants[o].bank = requester % MAX_BANKS;
        out->last_input = grants[o].input;
        out->last_slot = sim->in[grants[o].input].nominated[grants[o].bank].slot;
    }
}

/* Output stage: one grant per output, VC first, then input, each round robin */
static void output_stage(struct sim *sim, struct grant grants[PORTS])
{
    if (sim->form->arbiters) {
        output_stage_arbiters(sim, grants);
        return;
    }
    for (int o = 0; o < PORTS; o++) {
        struct output *out = &sim->out[o];
        int request[VCS][PORTS];
        int bank_at[PORTS];

        memset(request, 0, sizeof request);
        grants[o].input = -1;
        for (int i = 0; i < PORTS; i++) {
            for (int bank = 0; bank < sim->form->banks; bank++) {
                const struct nomination *nom = &sim->in[i].nominated[bank];
                int vc;

                if (!nom->valid || !(nom->outputs & (1u << o)))
                    continue;
                if (sim->form->review && out->last_input == i && out->last_slot == nom->slot)
                    continue;
                vc = sim->in[i].slot[nom->slot].out_vc[o];
                if (has_room(out, o, vc)) {
                    request[vc][i] = nom->urgent ? 2 : 1;
                    bank_at[i] = bank;
                }
            }
        }

        out->last_input = -1;
        /* While an urgent nomination asks, only urgent nominations take part */
        int hot = 0;

        for (int v = 0; v < VCS; v++)
            for (int i = 0; i < PORTS; i++)
                hot |= request[v][i] == 2;
        for (int k = 0; k < VCS && grants[o].input < 0; k++) {
            int vc = (out->vc_pointer + k) % VCS;

            for (int m = 0; m < PORTS; m++) {
                int i = (out->input_pointer[vc] + m) % PORTS;

                if (!request[vc][i] || (hot && request[vc][i] != 2))
                    continue;
                grants[o].input = i;
                grants[o].bank = bank_at[i];
                out->last_input = i;
                out->last_slot = sim->in[i].nominated[bank_at[i]].slot;
                out->vc_pointer = (vc + 1) % VCS;
                out->input_pointer[vc] = (i + 1) % PORTS;
                break;
            }
        }
    }
}

/*
 * Input stage with arbiters. Each bank takes its top (output, group) pair
 * among those it has a candidate for. When both banks take the same output,
 * the output's bank arbiter decides which one keeps it, and the other bank
 * takes its next pair among the outputs left. A bank never nominates the
 * output the other bank took. The slot is the held slot of the group or the
 * next one from the group's pointer.
 */
static unsigned offer_of(const struct sim *sim, const struct input *in, int bank, int s, long cycle, unsigned shut)
{
    const struct slot *slot = &in->slot[s];
    unsigned offer = 0;

    if (!slot->busy || slot->routed > cycle || bank_of(sim, s) != bank)
        return 0;
    for (int o = 0; o < PORTS; o++) {
        int g = group_of(in, s, o);
        int h = held_slot(in, bank, o, g);

        if ((slot->pending & (1u << o)) && has_room(&sim->out[o], o, slot->out_vc[o]) && (h < 0 || h == s) &&
            !(shut & (1u << (o * VCS + g))))
            offer |= 1u << o;
    }
    return offer;
}

/*
 * Pairs that a bank leaves out for its owed sibling. The sibling's nomination
 * now at the output may be granted in this cycle, so a pair that it names
 * stays open.
 */
static unsigned left_out(const struct input *in, int bank)
{
    const struct nomination *nom = &in->nominated[1 - bank];
    unsigned named = 0;

    if (nom->valid)
        for (int o = 0; o < PORTS; o++)
            if (nom->outputs & (1u << o))
                named |= 1u << (o * VCS + group_of(in, nom->slot, o));
    return in->keep[bank] & ~named;
}

/* Pairs of the bank's held spike groups */
static unsigned first_pairs(const struct input *in, int bank)
{
    unsigned first = 0;

    for (int o = 0; o < PORTS; o++)
        for (int g = 0; g < (o == LOCAL ? 1 : SPIKE_VCS); g++)
            if (in->held[bank][o][g])
                first |= 1u << (o * VCS + g);
    return first;
}

/*
 * A bank's pair order: passed pairs, then first pairs, then the rest, each in
 * the arbiter's order. The passed pairs are a top part of the arbiter's order.
 */
static int pair_pick(const struct input *in, int bank, unsigned pairs)
{
    unsigned first = first_pairs(in, bank) & ~in->passed[bank];

    if (pairs & in->passed[bank])
        pairs &= in->passed[bank];
    else if (pairs & first)
        pairs &= first;
    return arbiter_pick(&in->pair_above[bank][0][0], PAIRS, pairs);
}

/* A first pair on top or chosen passes over every pair above it when one of them has a candidate */
static unsigned pair_pass(const struct input *in, int bank, int top, unsigned pairs)
{
    unsigned above = 0;

    if (top < 0 || !(first_pairs(in, bank) & ~in->passed[bank] & (1u << top)))
        return 0;
    for (int p = 0; p < PAIRS; p++)
        if (p != top && in->pair_above[bank][p][top])
            above |= 1u << p;
    return (above & pairs) ? above : 0;
}

static unsigned pairs_of(const struct input *in, const unsigned offer[SLOTS], unsigned outputs)
{
    unsigned pairs = 0;

    for (int s = 0; s < SLOTS; s++)
        for (int o = 0; o < PORTS; o++)
            if (offer[s] & outputs & (1u << o))
                pairs |= 1u << (o * VCS + group_of(in, s, o));
    return pairs;
}

static int slot_for(struct input *in, int bank, const unsigned offer[SLOTS], int output, int group)
{
    int held = held_slot(in, bank, output, group);
    int *pointer = &in->slot_pointer[bank][output][group];
    int chosen = -1;

    if (held >= 0)
        return held;
    for (int k = 0; k < SLOTS && chosen < 0; k++) {
        int s = (*pointer + k) % SLOTS;

        if ((offer[s] & (1u << output)) && group_of(in, s, output) == group)
            chosen = s;
    }
    *pointer = (chosen + 1) % SLOTS;
    return chosen;
}

static void input_stage_arbiters(struct sim *sim, long cycle, struct nomination next[PORTS][MAX_BANKS])
{
    for (int i = 0; i < PORTS; i++) {
        struct input *in = &sim->in[i];
        unsigned offer[MAX_BANKS][SLOTS];
        int top[MAX_BANKS];
        int lead = 0;
        unsigned taken = 0;
        unsigned keep_off = 0;
        unsigned pairs[MAX_BANKS];
        unsigned passing[MAX_BANKS];
        unsigned nominated[MAX_BANKS] = {0, 0};

        for (int bank = 0; bank < MAX_BANKS; bank++) {
            unsigned shut = left_out(in, bank);

            next[i][bank].valid = 0;
            for (int s = 0; s < SLOTS; s++)
                offer[bank][s] = offer_of(sim, in, bank, s, cycle, shut);
            pairs[bank] = pairs_of(in, offer[bank], ~0u);
            top[bank] = pair_pick(in, bank, pairs[bank]);
            passing[bank] = pair_pass(in, bank, top[bank], pairs[bank]);
        }
        if (top[0] >= 0 && top[1] >= 0) {
            int x = top[0] / VCS;

            if (top[1] / VCS == x) {
                unsigned clash = 1u << (top[0] % VCS) | 1u << (VCS + top[1] % VCS);

                lead = arbiter_pick(&in->bank_above[x][0][0], ENTRIES, clash) / VCS;
            } else {
                keep_off = 1u << (top[1] / VCS);
            }
        }

        for (int order = 0; order < MAX_BANKS; order++) {
            int bank = order == 0 ? lead : 1 - lead;
            int pair = order == 0 ? top[bank] : pair_pick(in, bank, pairs_of(in, offer[bank], ~taken));
            struct nomination *nom = &next[i][bank];
            int output;
            int group;
            int chosen;

            if (pair < 0)
                continue;
            output = pair / VCS;
            group = pair % VCS;
            chosen = slot_for(in, bank, offer[bank], output, group);
            passing[bank] |= pair_pass(in, bank, pair, pairs[bank]);
            arbiter_move(&in->pair_above[bank][0][0], PAIRS, pair);
            arbiter_move(&in->bank_above[output][0][0], ENTRIES, bank * VCS + group);
            nominated[bank] = 1u << pair;

            nom->valid = 1;
            nom->slot = chosen;
            nom->output = output;
            nom->vc = group;
            nom->outputs = offer[bank][chosen] & ~taken & (order == 0 ? ~keep_off : ~0u);
            nom->held = 0;
            for (int o = 0; o < PORTS; o++)
                if ((nom->outputs & (1u << o)) && held_slot(in, bank, o, group_of(in, chosen, o)) == chosen)
                    nom->held |= 1u << o;
            taken |= nom->outputs;
        }
        for (int bank = 0; bank < MAX_BANKS; bank++)
            in->passed[bank] = (in->passed[bank] | passing[bank]) & ~nominated[bank];
    }
}

/* Input stage: per bank, round robin over outputs, then over slots */
static void input_stage(struct sim *sim, long cycle, struct nomination next[PORTS][MAX_BANKS])
{
    if (sim->form->arbiters) {
        input_stage_arbiters(sim, cycle, next);
        return;
    }
    for (int i = 0; i < PORTS; i++) {
        struct input *in = &sim->in[i];
        unsigned taken = 0;
        int first = sim->form->review ? in->first_bank : 0;
        int urgent[MAX_BANKS] = {0, 0};

        /* A bank whose nominations missed eight times in a row goes first and
         * keeps to the output it missed, while that output has a candidate */
        if (sim->form->review && sim->form->banks == 2) {
            for (int b = 0; b < 2; b++) {
                if (in->misses[b] < URGENT_AFTER)
                    continue;
                for (int s = 0; s < SLOTS; s++) {
                    const struct slot *slot = &in->slot[s];
                    int o = __builtin_ctz(in->urgent_output[b]);

                    if (slot->busy && slot->routed <= cycle && bank_of(sim, s) == b &&
                        (slot->pending & in->urgent_output[b]) && has_room(&sim->out[o], o, slot->out_vc[o]))
                        urgent[b] = 1;
                }
            }
            if (urgent[0] != urgent[1])
                first = urgent[1];
        }

        for (int order = 0; order < sim->form->banks; order++) {
            int bank = sim->form->banks == 2 ? (first + order) % 2 : 0;
            unsigned offer[SLOTS];
            unsigned wanted = 0;
            unsigned any = 0;
            int chosen_output;
            int chosen_vc;
            int chosen_slot = -1;

            next[i][bank].valid = 0;
            next[i][bank].urgent = urgent[bank];
            next[i][bank].first = order == 0;
            next[i][bank].blocked = 0;
            for (int s = 0; s < SLOTS; s++) {
                const struct slot *slot = &in->slot[s];

                offer[s] = 0;
                if (!slot->busy || slot->routed > cycle || bank_of(sim, s) != bank)
                    continue;
                if (!sim->form->ideal && !sim->form->review && was_nominated(in, s))
                    continue;
                for (int o = 0; o < PORTS; o++)
                    if ((slot->pending & (1u << o)) && has_room(&sim->out[o], o, slot->out_vc[o]))
                        wanted |= 1u << o;
                for (int o = 0; o < PORTS; o++)
                    if ((slot->pending & (1u << o)) && !(taken & (1u << o)) &&
                        has_room(&sim->out[o], o, slot->out_vc[o]))
                        offer[s] |= 1u << o;
                any |= offer[s];
            }
            if (order == 1 && next[i][first].valid)
                next[i][first].blocked = wanted & taken;
            if (order == 0 && next[i][bank].urgent) {
                any &= in->urgent_output[bank];
                for (int s = 0; s < SLOTS; s++)
                    if (!(offer[s] & in->urgent_output[bank]))
                        offer[s] = 0;
            }
            if (!any)
                continue;

            chosen_output = first_from(any, in->output_pointer[bank]);
            chosen_vc = 0;
            if (sim->form->review) {
                unsigned vcs = 0;

                for (int s = 0; s < SLOTS; s++)
                    if (offer[s] & (1u << chosen_output))
                        vcs |= 1u << vc_class(in, s, chosen_output);
                for (int k = 0; k < VCS; k++) {
                    int v = (in->vc_pointer[bank][chosen_output] + k) % VCS;

                    if (vcs & (1u << v)) {
                        chosen_vc = v;
                        break;
                    }
                }
            }
            for (int k = 0; k < SLOTS && chosen_slot < 0; k++) {
                int s = (in->slot_pointer[bank][chosen_output][chosen_vc] + k) % SLOTS;

                if ((offer[s] & (1u << chosen_output)) &&
                    (!sim->form->review || vc_class(in, s, chosen_output) == chosen_vc))
                    chosen_slot = s;
            }

            next[i][bank].valid = 1;
            next[i][bank].slot = chosen_slot;
            next[i][bank].output = chosen_output;
            next[i][bank].vc = chosen_vc;
            /* With the review rules the VC and slot pointers move at the
             * nomination, so the next cycle asks for another slot while this
             * one's outcome is not known, unless they hold a missed slot, which
             * is then asked for again until it is granted or stops being a
             * candidate */
            if (sim->form->review) {
                int *pointer = &in->slot_pointer[bank][chosen_output][chosen_vc];
                int *hold = &in->slot_hold[bank][chosen_output][chosen_vc];
                int retry = *hold && *pointer == chosen_slot;

                if (!retry) {
                    *pointer = (chosen_slot + 1) % SLOTS;
                    *hold = 0;
                    in->vc_pointer[bank][chosen_output] = (chosen_vc + 1) % VCS;
                }
            }
            next[i][bank].outputs = offer[chosen_slot];
            taken |= offer[chosen_slot];
        }
    }
}

/*
 * The outcome of a nomination moves its input pointers one cycle late. A grant
 * moves the output pointer past the granted output, and a miss parks it on the
 * nominated output, so the refused output is asked first again.
 */
static void apply_grants(struct sim *sim, const struct grant grants[PORTS], unsigned freed[PORTS])
{
    for (int i = 0; i < PORTS; i++)
        freed[i] = 0;

    for (int i = 0; i < PORTS; i++) {
        struct input *in = &sim->in[i];

        for (int bank = 0; bank < sim->form->banks; bank++) {
            const struct nomination *nom = &in->nominated[bank];
            struct slot *slot;
            unsigned sent = 0;

            if (!nom->valid)
                continue;
            slot = &in->slot[nom->slot];
            for (int o = 0; o < PORTS; o++)
                if (grants[o].input == i && grants[o].bank == bank)
                    sent |= 1u << o;
            if (sim->form->arbiters) {
                int o = nom->output;

                /* A miss of the chosen output holds the slot while its branch is pending */
                /* and the pointer goes on from just past it when the hold ends */
                if (!(sent & (1u << o)) && (slot->pending & (1u << o)) && held_slot(in, bank, o, nom->vc) < 0) {
                    in->held[bank][o][nom->vc] = nom->slot + 1;
                    in->slot_pointer[bank][o][nom->vc] = (nom->slot + 1) % SLOTS;
                }
                for (int k = 0; k < PORTS; k++)
                    if ((sent & (1u << k)) && held_slot(in, bank, k, group_of(in, nom->slot, k)) == nom->slot)
                        in->held[bank][k][group_of(in, nom->slot, k)] = 0;
                slot->pending &= ~sent;
                if (sent && !slot->pending)
                    freed[i] |= 1u << nom->slot;
                continue;
            }
            if (sim->form->review) {
                if (sent & (1u << nom->output)) {
                    in->misses[bank] = 0;
                } else if (!nom->repeat && in->misses[bank] < URGENT_AFTER) {
                    if (!in->misses[bank])
                        in->urgent_output[bank] = 1u << nom->output;
                    in->misses[bank]++;
                }
            }
            /* A miss holds the VC and slot pointers on the missed slot until
             * the output grants it (the VC2 head has no slot pointer) */
            if (sim->form->review && nom->vc < 2) {
                int o = nom->output;
                int v = nom->vc;

                if (sent & (1u << o)) {
                    if (in->slot_hold[bank][o][v] && in->slot_pointer[bank][o][v] == nom->slot) {
                        in->slot_pointer[bank][o][v] = (nom->slot + 1) % SLOTS;
                        in->slot_hold[bank][o][v] = 0;
                    }
                } else if (!in->slot_hold[bank][o][v] && !nom->repeat) {
                    in->slot_pointer[bank][o][v] = nom->slot;
                    in->slot_hold[bank][o][v] = 1;
                    in->vc_pointer[bank][o] = v;
                }
            }
            if (!sent) {
                in->output_pointer[bank] = first_from(nom->outputs, in->output_pointer[bank]);
                continue;
            }
            if (sim->form->review && nom->first && (sent & nom->blocked))
                in->first_bank = 1 - bank;

            in->output_pointer[bank] = (first_from(sent, in->output_pointer[bank]) + 1) % PORTS;
            for (int o = 0; o < PORTS; o++)
                if ((sent & (1u << o)) && !sim->form->review)
                    in->slot_pointer[bank][o][0] = (nom->slot + 1) % SLOTS;

            slot->pending &= ~sent;
            if (!slot->pending)
                freed[i] |= 1u << nom->slot;
        }
    }
}

static int choose_bank(const struct sim *sim, const struct input *in, int vc)
{
    int used[MAX_BANKS] = {0, 0};
    int free_in_vc[MAX_BANKS] = {0, 0};

    for (int s = 0; s < SLOTS; s++) {
        int bank = bank_of(sim, s);

        if (in->slot[s].busy)
            used[bank]++;
        else if (s / POOL == vc)
            free_in_vc[bank]++;
    }
    if (sim->form->banks == 1)
        return 0;
    if (!free_in_vc[0])
        return 1;
    if (!free_in_vc[1])
        return 0;
    return used[1] < used[0] ? 1 : 0;
}

static int write_slot(struct sim *sim, int i, long cycle)
{
    struct input *in = &sim->in[i];
    int vc = in->arrival_vc;
    int bank = choose_bank(sim, in, vc);

    for (int s = vc * POOL; s < (vc + 1) * POOL; s++) {
        struct slot *slot = &in->slot[s];

        if (slot->busy || bank_of(sim, s) != bank)
            continue;
        slot->busy = 1;
        slot->vc = vc;
        slot->pending = 1u << in->arrival_out;
        for (int o = 0; o < PORTS; o++)
            slot->out_vc[o] = output_vc(i, o, vc);
        slot->routed = cycle + 1;
        return 0;
    }
    return -1;
}

/* Upstream sender: a flit whenever a VC has a credit, VC picked as the bench peer does */
static void offer_flit(struct sim *sim, int i)
{
    struct input *in = &sim->in[i];
    int vcs = i == LOCAL ? 1 : SPIKE_VCS;
    int ready[VCS] = {0, 0, 0};
    int count = 0;
    int vc;
    int draw;
    int total = 0;
    int k = 0;

    in->arrival = 0;
    if (single_flow && i != WEST)
        return;
    for (int v = 0; v < vcs; v++) {
        ready[v] = in->upstream[v] > 0;
        count += ready[v];
    }
    if (!count)
        return;
    vc = i == LOCAL ? 0 : pick(sim, VCS);
    while (!ready[vc])
        vc = (vc + 1) % VCS;

    for (int m = 0; m < 3; m++)
        total += weights[i][m];
    draw = pick(sim, total);
    while (draw >= weights[i][k])
        draw -= weights[i][k++];

    in->upstream[vc]--;
    in->arrival = 1;
    in->arrival_vc = vc;
    in->arrival_out = single_flow ? EAST : routes[i][k];
    sim->sent++;
}

static int check_credits(const struct sim *sim)
{
    for (int i = 0; i < PORTS; i++) {
        const struct input *in = &sim->in[i];
        int vcs = i == LOCAL ? 1 : SPIKE_VCS;

        for (int v = 0; v < vcs; v++) {
            int held = in->upstream[v] + in->owed[v] + in->pulse[v] + (in->arrival && in->arrival_vc == v);

            for (int s = v * POOL; s < (v + 1) * POOL; s++)
                held += in->slot[s].busy;
            if (held != CREDITS)
                return -1;
        }
    }
    for (int o = 0; o < LOCAL; o++)
        for (int v = 0; v < VCS; v++)
            if (sim->out[o].credit[v] + sim->out[o].due_count[v] != CREDITS)
                return -1;
    return 0;
}

static int step(struct sim *sim, long cycle, int measure)
{
    struct grant grants[PORTS];
    struct nomination next[PORTS][MAX_BANKS];
    unsigned freed[PORTS];

    memset(next, 0, sizeof next);

    /*
     * The ideal form shows this cycle's grants to the input stage, which needs
     * no exclusion then. The room hint still comes from the counters as they
     * were before these grants in both forms.
     */
    sim->cycle = cycle;
    output_stage(sim, grants);
    if (sim->form->ideal) {
        apply_grants(sim, grants, freed);
        input_stage(sim, cycle, next);
    } else {
        input_stage(sim, cycle, next);
        apply_grants(sim, grants, freed);
    }

    /* Output ports: sends, credit returns, ejection queue */
    for (int o = 0; o < PORTS; o++) {
        struct output *out = &sim->out[o];
        int sending = grants[o].input >= 0;

        if (o == LOCAL) {
            if (sending && out->ejecting >= EJECT_DEPTH)
                return -1;
            if (out->ejecting)
                out->ejecting--;
            out->ejecting += sending;
        } else {
            if (sending) {
                const struct input *in = &sim->in[grants[o].input];
                int vc = in->slot[in->nominated[grants[o].bank].slot].out_vc[o];

                if (out->credit[vc] <= 0 || out->due_count[vc] >= CREDITS)
                    return -1;
                out->credit[vc]--;
                out->due[vc][(out->due_head[vc] + out->due_count[vc]) % CREDITS] = cycle + 1 + CREDIT_DELAY;
                out->due_count[vc]++;
            }
            for (int v = 0; v < VCS; v++) {
                if (out->due_count[v] && out->due[v][out->due_head[v]] <= cycle) {
                    out->due_head[v] = (out->due_head[v] + 1) % CREDITS;
                    out->due_count[v]--;
                    out->credit[v]++;
                }
            }
        }
        if (sending) {
            sim->departed++;
            if (measure)
                out->busy++;
        }
    }

    /* Inputs: frees, slot write, credit pulses, next offered flit */
    for (int i = 0; i < PORTS; i++) {
        struct input *in = &sim->in[i];

        for (int s = 0; s < SLOTS; s++) {
            if (freed[i] & (1u << s)) {
                in->slot[s].busy = 0;
                in->owed[in->slot[s].vc]++;
            }
        }
        if (in->arrival && write_slot(sim, i, cycle))
            return -1;
        for (int v = 0; v < VCS; v++) {
            in->upstream[v] += in->pulse[v];
            in->pulse[v] = in->owed[v] > 0;
            in->owed[v] -= in->pulse[v];
        }
        offer_flit(sim, i);
        for (int bank = 0; bank < MAX_BANKS; bank++) {
            const struct nomination *old = &in->nominated[bank];
            struct nomination *new = &next[i][bank];

            new->repeat = new->valid && old->valid && new->slot == old->slot &&
                          grants[new->output].input == i && grants[new->output].bank == bank;
        }
        memcpy(in->nominated, next[i], sizeof in->nominated);
    }
    return check_credits(sim);
}

static int run(const struct form *form, int seed, double busy[PORTS])
{
    struct sim *sim = calloc(1, sizeof *sim);
    long cycles = WARMUP + window;
    long held = 0;
    int status = 0;

    if (!sim)
        return -1;
    sim->form = form;
    sim->rng = (uint64_t)seed * 0x2545F4914F6CDD1DULL + 1;
    for (int p = 0; p < PORTS; p++) {
        for (int v = 0; v < VCS; v++) {
            sim->in[p].upstream[v] = v == 0 || (v == 1 && p != LOCAL) ? CREDITS : 0;
            sim->out[p].credit[v] = CREDITS;
            arbiter_reset(&sim->out[p].requester_above[v][0][0], REQUESTERS);
        }
        arbiter_reset(&sim->out[p].group_above[0][0], VCS);
        for (int bank = 0; bank < MAX_BANKS; bank++)
            arbiter_reset(&sim->in[p].pair_above[bank][0][0], PAIRS);
        for (int o = 0; o < PORTS; o++)
            arbiter_reset(&sim->in[p].bank_above[o][0][0], ENTRIES);
    }

    for (long cycle = 0; cycle < cycles && !status; cycle++)
        status = step(sim, cycle, cycle >= WARMUP);

    for (int i = 0; i < PORTS; i++) {
        held += sim->in[i].arrival;
        for (int s = 0; s < SLOTS; s++)
            held += sim->in[i].slot[s].busy;
    }
    if (sim->sent != sim->departed + held)
        status = -1;
    for (int o = 0; o < PORTS; o++) {
        if (sim->out[o].busy < 0 || sim->out[o].busy > window)
            status = -1;
        busy[o] = 100.0 * (double)sim->out[o].busy / window;
    }
    free(sim);
    return status;
}

static int parse_number(const char *text, long *value)
{
    char *end;

    *value = strtol(text, &end, 10);
    return *end || end == text || *value < 1;
}

int main(int argc, char **argv)
{
    static const struct form forms[] = {
        {"one nomination", 1, 0, 0, 0},
        {"two banks", 2, 0, 0, 0},
        {"one nomination, outcome known at once", 1, 1, 0, 0},
        {"one nomination, review rules", 1, 0, 1, 0},
        {"two banks, review rules", 2, 0, 1, 0},
        {"two banks, pair arbiters, holds and owed requesters", 2, 0, 1, 1},
    };
    int seeds[16];
    int count = 0;

    for (int k = 1; k < argc; k++) {
        long value;

        if (!strcmp(argv[k], "-f")) {
            single_flow = 1;
        } else if (!strcmp(argv[k], "-w") && k + 1 < argc) {
            if (parse_number(argv[++k], &window))
                goto usage;
        } else if (count < 16 && !parse_number(argv[k], &value)) {
            seeds[count++] = (int)value;
        } else {
            goto usage;
        }
    }
    if (!count)
        goto usage;

    printf("busy per output over %ld cycles after %d cycles of warm-up\n", window, WARMUP);
    for (size_t f = 0; f < sizeof forms / sizeof forms[0]; f++) {
        double lowest = 100.0;
        int lowest_output = 0;
        int lowest_seed = 0;

        for (int k = 0; k < count; k++) {
            double busy[PORTS];

            if (run(&forms[f], seeds[k], busy)) {
                printf("%s, seed %d: credit or flit count broken, no figures\n", forms[f].name, seeds[k]);
                return 1;
            }
            printf("%s, seed %d:", forms[f].name, seeds[k]);
            for (int o = 0; o < PORTS; o++) {
                printf(" %s %.1f%%", port_names[o], busy[o]);
                if (busy[o] < lowest) {
                    lowest = busy[o];
                    lowest_output = o;
                    lowest_seed = seeds[k];
                }
            }
            printf("\n");
        }
        printf("%s: every output at %.0f%% or more on every seed: %s (lowest %.2f%%, %s, seed %d)\n",
               forms[f].name, TARGET, lowest >= TARGET ? "yes" : "no", lowest,
               port_names[lowest_output], lowest_seed);
    }
    return 0;

usage:
    fprintf(stderr, "usage: %s [-f] [-w cycles] seed...\n", argv[0]);
    return 2;
}
