/* Fritillary-AER transaction-level reference model */
#include "fa_ref.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#define TREES 4096
#define ENTRY_WRITTEN 0x80
#define TYPE_SPIKE 0

struct router {
    unsigned char enables;
    unsigned char down;
    unsigned char *table;
    long long errors[FA_REF_CLASSES];
};

struct group;

struct expect {
    int tile;
    int step;
    uint64_t flit;
    long count;
    struct group *group;
    struct expect *bucket_next;
    struct expect *group_prev;
    struct expect *group_next;
};

struct group {
    int tile;
    int step;
    long outstanding;
    struct expect *members;
    struct group *bucket_next;
};

struct hop_item {
    int x;
    int y;
    int port;
    int vc;
    int links;
    int branches;
};

/* A remaining branch mask of -1 marks a copy that arrives and is routed in full */
#define UNROUTED (-1)

static int width;
static int height;
static struct router *routers;

static struct expect **expect_buckets;
static size_t expect_bucket_count;
static size_t expect_count;

static struct group **group_buckets;
static size_t group_bucket_count;
static size_t group_count;

/* Failure of the caller */
static void fail(const char *format, ...)
{
    va_list args;

    fputs("fa_ref: ", stderr);
    va_start(args, format);
    vfprintf(stderr, format, args);
    va_end(args);
    fputc('\n', stderr);
    fflush(stderr);
    abort();
}

static void *allocate(size_t count, size_t size)
{
    void *memory = calloc(count, size);

    if (memory == NULL)
        fail("out of memory");
    return memory;
}

static void check_started(void)
{
    if (routers == NULL)
        fail("fa_ref_reset has not been called");
}

int fa_ref_started(void)
{
    return routers != NULL;
}

static struct router *router_at(int x, int y)
{
    check_started();
    if (x < 0 || x >= width || y < 0 || y >= height)
        fail("router (%d,%d) is outside the %dx%d torus", x, y, width, height);
    return &routers[y * width + x];
}

/* Counts move in both directions when a copy's route is taken back */
static void count_error(struct router *router, int cls, int sign)
{
    router->errors[cls] += sign;
    if (router->errors[cls] < 0)
        fail("error class %d at (%d,%d) taken back below zero", cls,
             (int)(router - routers) % width, (int)(router - routers) / width);
}

/* Torus geometry */
static int is_x_port(int port)
{
    return port == FA_REF_EAST || port == FA_REF_WEST;
}

static int opposite(int port)
{
    return port ^ 1;
}

static void neighbour(int x, int y, int port, int *next_x, int *next_y)
{
    *next_x = x;
    *next_y = y;
    switch (port) {
    case FA_REF_EAST:
        *next_x = (x + 1) % width;
        break;
    case FA_REF_WEST:
        *next_x = (x + width - 1) % width;
        break;
    case FA_REF_NORTH:
        *next_y = (y + 1) % height;
        break;
    default:
        *next_y = (y + height - 1) % height;
        break;
    }
}

static int dateline_output(int x, int y, int port)
{
    switch (port) {
    case FA_REF_EAST:
        return x == width - 1;
    case FA_REF_WEST:
        return x == 0;
    case FA_REF_NORTH:
        return y == height - 1;
    default:
        return y == 0;
    }
}

/* An input sees the link leaving the neighbour on the opposite port. */
static int dateline_input(int x, int y, int port)
{
    int from_x;
    int from_y;

    neighbour(x, y, port, &from_x, &from_y);
    return dateline_output(from_x, from_y, opposite(port));
}

static int port_enabled(int x, int y, int port)
{
    return (routers[y * width + x].enables >> port) & 1;
}

static int output_live(int x, int y, int port, int vc)
{
    return port_enabled(x, y, port) && !(vc == 0 && dateline_output(x, y, port));
}

static int input_live(int x, int y, int port, int vc)
{
    return port_enabled(x, y, port) && !(vc == 0 && dateline_input(x, y, port));
}

/* Branch rules, in the order of the routing table. Returns -1 with the
 * output VC for a legal branch, else the error class that removes it. */
static int branch_rule(int x, int y, int in_port, int in_vc, int out_port, int *out_vc)
{
    int dateline;

    *out_vc = 0;
    if (out_port == FA_REF_LOCAL)
        return -1;

    dateline = dateline_output(x, y, out_port);
    if (in_port == FA_REF_LOCAL) {
        *out_vc = dateline;
    } else if (out_port == in_port) {
        return FA_REF_TURN;
    } else if (!is_x_port(in_port) && is_x_port(out_port)) {
        return FA_REF_TURN;
    } else if (is_x_port(in_port) && !is_x_port(out_port)) {
        *out_vc = dateline;
    } else if (in_vc == 0) {
        *out_vc = dateline;
    } else if (dateline) {
        return FA_REF_TURN;
    } else {
        *out_vc = 1;
    }

    if (!port_enabled(x, y, out_port))
        return FA_REF_DISABLED_BRANCH;
    return -1;
}

/* Hash tables of expected deliveries */
static size_t mix(uint64_t value)
{
    value ^= value >> 33;
    value *= 0xff51afd7ed558ccdULL;
    value ^= value >> 33;
    value *= 0xc4ceb9fe1a85ec53ULL;
    value ^= value >> 33;
    return (size_t)value;
}

static size_t group_hash(int tile, int step)
{
    return mix(((uint64_t)(uint32_t)tile << 32) | (uint32_t)step);
}

static size_t expect_hash(int tile, int step, uint64_t flit)
{
    return mix(group_hash(tile, step) ^ mix(flit));
}

static void grow_expects(void)
{
    size_t count = expect_bucket_count * 2;
    struct expect **buckets = (struct expect **)allocate(count, sizeof *buckets);
    size_t index;

    for (index = 0; index < expect_bucket_count; index++) {
        struct expect *entry = expect_buckets[index];

        while (entry != NULL) {
            struct expect *next = entry->bucket_next;
            size_t slot = expect_hash(entry->tile, entry->step, entry->flit) & (count - 1);

            entry->bucket_next = buckets[slot];
            buckets[slot] = entry;
            entry = next;
        }
    }
    free(expect_buckets);
    expect_buckets = buckets;
    expect_bucket_count = count;
}

static void grow_groups(void)
{
    size_t count = group_bucket_count * 2;
    struct group **buckets = (struct group **)allocate(count, sizeof *buckets);
    size_t index;

    for (index = 0; index < group_bucket_count; index++) {
        struct group *group = group_buckets[index];

        while (group != NULL) {
            struct group *next = group->bucket_next;
            size_t slot = group_hash(group->tile, group->step) & (count - 1);

            group->bucket_next = buckets[slot];
            buckets[slot] = group;
            group = next;
        }
    }
    free(group_buckets);
    group_buckets = buckets;
    group_bucket_count = count;
}

static struct group *find_group(int tile, int step)
{
    struct group *group = group_buckets[group_hash(tile, step) & (group_bucket_count - 1)];

    while (group != NULL && (group->tile != tile || group->step != step))
        group = group->bucket_next;
    return group;
}

static struct expect *find_expect(int tile, int step, uint64_t flit)
{
    struct expect *entry =
        expect_buckets[expect_hash(tile, step, flit) & (expect_bucket_count - 1)];

    while (entry != NULL && (entry->tile != tile || entry->step != step || entry->flit != flit))
        entry = entry->bucket_next;
    return entry;
}

static void add_expect(int tile, int step, uint64_t flit)
{
    struct group *group = find_group(tile, step);
    struct expect *entry;
    size_t slot;

    if (group == NULL) {
        if (group_count >= group_bucket_count)
            grow_groups();
        group = (struct group *)allocate(1, sizeof *group);
        group->tile = tile;
        group->step = step;
        slot = group_hash(tile, step) & (group_bucket_count - 1);
        group->bucket_next = group_buckets[slot];
        group_buckets[slot] = group;
        group_count++;
    }
    group->outstanding++;

    entry = find_expect(tile, step, flit);
    if (entry != NULL) {
        entry->count++;
        return;
    }

    if (expect_count >= expect_bucket_count)
        grow_expects();
    entry = (struct expect *)allocate(1, sizeof *entry);
    entry->tile = tile;
    entry->step = step;
    entry->flit = flit;
    entry->count = 1;
    entry->group = group;
    slot = expect_hash(tile, step, flit) & (expect_bucket_count - 1);
    entry->bucket_next = expect_buckets[slot];
    expect_buckets[slot] = entry;
    entry->group_next = group->members;
    if (group->members != NULL)
        group->members->group_prev = entry;
    group->members = entry;
    expect_count++;
}

static void remove_expect(struct expect *entry)
{
    struct expect **link =
        &expect_buckets[expect_hash(entry->tile, entry->step, entry->flit) & (expect_bucket_count - 1)];

    while (*link != entry)
        link = &(*link)->bucket_next;
    *link = entry->bucket_next;

    if (entry->group_prev != NULL)
        entry->group_prev->group_next = entry->group_next;
    else
        entry->group->members = entry->group_next;
    if (entry->group_next != NULL)
        entry->group_next->group_prev = entry->group_prev;

    free(entry);
    expect_count--;
}

static void remove_group(struct group *group)
{
    struct group **link =
        &group_buckets[group_hash(group->tile, group->step) & (group_bucket_count - 1)];

    while (group->members != NULL)
        remove_expect(group->members);
    while (*link != group)
        link = &(*link)->bucket_next;
    *link = group->bucket_next;
    free(group);
    group_count--;
}

static void clear_expects(void)
{
    size_t index;

    for (index = 0; index < group_bucket_count; index++)
        while (group_buckets[index] != NULL)
            remove_group(group_buckets[index]);
    free(group_buckets);
    free(expect_buckets);
    group_buckets = NULL;
    expect_buckets = NULL;
    group_bucket_count = 0;
    expect_bucket_count = 0;
}

/* Configuration */
void fa_ref_reset(int new_width, int new_height)
{
    int tile;

    if (new_width < 1 || new_width > 256 || new_height < 1 || new_height > 256)
        fail("torus size %dx%d is outside 1x1 to 256x256", new_width, new_height);

    if (routers != NULL) {
        for (tile = 0; tile < width * height; tile++)
            free(routers[tile].table);
        free(routers);
        clear_expects();
    }

    width = new_width;
    height = new_height;
    routers = (struct router *)allocate((size_t)width * height, sizeof *routers);

    /* Both ports of a dimension of size 1 stay disabled, as bring-up requires. */
    for (tile = 0; tile < width * height; tile++)
        routers[tile].enables = (width > 1 ? 0x3 : 0) | (height > 1 ? 0xC : 0);

    expect_bucket_count = 1024;
    expect_buckets = (struct expect **)allocate(expect_bucket_count, sizeof *expect_buckets);
    group_bucket_count = 256;
    group_buckets = (struct group **)allocate(group_bucket_count, sizeof *group_buckets);
    expect_count = 0;
    group_count = 0;
}

void fa_ref_set_port_enable(int x, int y, int mask)
{
    struct router *router = router_at(x, y);

    if (mask < 0 || mask > 0xF)
        fail("port enable 0x%x at (%d,%d) is not a 4-bit mask", mask, x, y);
    router->enables = (unsigned char)mask;
}

void fa_ref_set_entry(int x, int y, int tree, int mask)
{
    struct router *router = router_at(x, y);

    if (tree < 0 || tree >= TREES)
        fail("tree %d at (%d,%d) is outside 0 to 4095", tree, x, y);
    if (mask < 0 || mask > 0x1F)
        fail("entry mask 0x%x for tree %d at (%d,%d) is not a 5-bit mask", mask, tree, x, y);
    if (router->table == NULL)
        router->table = (unsigned char *)allocate(TREES, 1);
    router->table[tree] = (unsigned char)(ENTRY_WRITTEN | mask);
}

/* Spike routing */
static int hop(int x, int y, int in_port, int in_vc, int tree, int *vc1_mask, int sign)
{
    struct router *router = router_at(x, y);
    int entry;
    int out_mask = 0;
    int vc1 = 0;
    int port;

    if (vc1_mask != NULL)
        *vc1_mask = 0;
    if (in_port < 0 || in_port > FA_REF_LOCAL)
        fail("input port %d at (%d,%d) is outside 0 to 4", in_port, x, y);
    if (in_vc < 0 || in_vc > 1 || (in_port == FA_REF_LOCAL && in_vc != 0))
        fail("a spike cannot be routed from port %d VC %d at (%d,%d)", in_port, in_vc, x, y);
    if (tree < 0 || tree >= TREES)
        fail("tree %d at (%d,%d) is outside 0 to 4095", tree, x, y);

    /* Dead input drops before the table lookup */
    if (in_port != FA_REF_LOCAL && !input_live(x, y, in_port, in_vc)) {
        count_error(router, FA_REF_DEAD_CHANNEL, sign);
        return 0;
    }

    if (router->table == NULL || !(router->table[tree] & ENTRY_WRITTEN))
        fail("tree %d at (%d,%d) is read before it was written", tree, x, y);
    entry = router->table[tree] & 0x1F;

    for (port = 0; port <= FA_REF_LOCAL; port++) {
        int out_vc;
        int removed;

        if (!((entry >> port) & 1))
            continue;
        removed = branch_rule(x, y, in_port, in_vc, port, &out_vc);
        if (removed >= 0) {
            count_error(router, removed, sign);
            continue;
        }
        out_mask |= 1 << port;
        vc1 |= out_vc << port;
    }

    if (out_mask == 0)
        count_error(router, FA_REF_NO_BRANCH, sign);
    if (vc1_mask != NULL)
        *vc1_mask = vc1;
    return out_mask;
}

int fa_ref_hop(int x, int y, int in_port, int in_vc, int tree, int *vc1_mask)
{
    return hop(x, y, in_port, in_vc, tree, vc1_mask, 1);
}

/* Removes an expected delivery that a route taken back had added */
static void drop_expect(int tile, int step, uint64_t flit)
{
    struct expect *entry = find_expect(tile, step, flit);

    if (entry == NULL)
        fail("no delivery of 0x%016llx in step %d at (%d,%d) is left to take back",
             (unsigned long long)flit, step, tile % width, tile / width);
    entry->group->outstanding--;
    if (--entry->count == 0)
        remove_expect(entry);
}

/* Remaining branches of a copy already routed at (x,y). A copy whose input
 * has been disabled is discarded: its branches toward disabled ports count as
 * removed waiting branches, and the others are lost without a count. */
static int route_remaining(const struct hop_item *item, int sign, uint64_t flit, int step,
                           struct hop_item *next, int *next_count)
{
    struct router *router = router_at(item->x, item->y);
    int discarded = item->port != FA_REF_LOCAL && !port_enabled(item->x, item->y, item->port);
    int deliveries = 0;
    int port;

    *next_count = 0;
    if (item->branches & ~0x1F)
        fail("branch mask 0x%x at (%d,%d) is not a 5-bit mask", item->branches, item->x, item->y);
    for (port = 0; port <= FA_REF_LOCAL; port++) {
        int out_vc;

        if (!((item->branches >> port) & 1))
            continue;
        if (port == FA_REF_LOCAL) {
            if (!discarded) {
                if (sign > 0)
                    add_expect(item->y * width + item->x, step, flit);
                else
                    drop_expect(item->y * width + item->x, step, flit);
                deliveries++;
            }
            continue;
        }
        if (branch_rule(item->x, item->y, item->port, item->vc, port, &out_vc) == FA_REF_TURN)
            fail("branch %d of a copy from port %d VC %d at (%d,%d) breaks a turn rule", port,
                 item->port, item->vc, item->x, item->y);
        if (!port_enabled(item->x, item->y, port)) {
            count_error(router, FA_REF_DISABLED_BRANCH, sign);
            continue;
        }
        if (discarded)
            continue;
        neighbour(item->x, item->y, port, &next[*next_count].x, &next[*next_count].y);
        next[*next_count].port = opposite(port);
        next[*next_count].vc = out_vc;
        next[*next_count].links = item->links + 1;
        next[*next_count].branches = UNROUTED;
        (*next_count)++;
    }
    return deliveries;
}

/* Walks a copy of a spike from one place onward, adding (sign 1) or taking
 * back (sign -1) its expected deliveries and route-stage error counts under
 * the current port enables. Returns the number of deliveries. */
static int walk(const struct hop_item *start, int step, uint64_t flit, int sign)
{
    int hop_limit = 2 * (width + height);
    int tree = (int)((flit >> 48) & 0xFFF);
    struct hop_item *stack;
    size_t stack_size = 64;
    size_t depth;
    int deliveries = 0;

    stack = (struct hop_item *)allocate(stack_size, sizeof *stack);
    stack[0] = *start;
    depth = 1;

    while (depth > 0) {
        struct hop_item item = stack[--depth];
        struct hop_item next[FA_REF_LOCAL];
        int next_count = 0;
        int index;

        if (routers[item.y * width + item.x].down)
            continue;

        if (item.branches == UNROUTED) {
            int vc1;
            int out_mask = hop(item.x, item.y, item.port, item.vc, tree, &vc1, sign);
            int port;

            if (out_mask & (1 << FA_REF_LOCAL)) {
                if (sign > 0)
                    add_expect(item.y * width + item.x, step, flit);
                else
                    drop_expect(item.y * width + item.x, step, flit);
                deliveries++;
            }
            for (port = 0; port < FA_REF_LOCAL; port++) {
                if (!((out_mask >> port) & 1))
                    continue;
                neighbour(item.x, item.y, port, &next[next_count].x, &next[next_count].y);
                next[next_count].port = opposite(port);
                next[next_count].vc = (vc1 >> port) & 1;
                next[next_count].links = item.links + 1;
                next[next_count].branches = UNROUTED;
                next_count++;
            }
        } else {
            deliveries += route_remaining(&item, sign, flit, step, next, &next_count);
        }

        for (index = 0; index < next_count; index++) {
            if (next[index].links > hop_limit)
                fail("tree %d from (%d,%d) exceeds %d links", tree, (int)((flit >> 40) & 0xFF),
                     (int)((flit >> 32) & 0xFF), hop_limit);
            if (depth == stack_size) {
                stack_size *= 2;
                stack = (struct hop_item *)realloc(stack, stack_size * sizeof *stack);
                if (stack == NULL)
                    fail("out of memory");
            }
            stack[depth++] = next[index];
        }
    }
    free(stack);
    return deliveries;
}

void fa_ref_inject(int x, int y, int step, long long flit)
{
    uint64_t stamped = (uint64_t)flit;
    struct hop_item start;

    router_at(x, y);
    if ((stamped >> 61) != TYPE_SPIKE)
        fail("injected flit 0x%016llx at (%d,%d) is not a spike", (unsigned long long)stamped, x, y);

    stamped &= ~(0xFFFFULL << 32);
    stamped |= ((uint64_t)x << 40) | ((uint64_t)y << 32);

    start.x = x;
    start.y = y;
    start.port = FA_REF_LOCAL;
    start.vc = 0;
    start.links = 0;
    start.branches = UNROUTED;
    walk(&start, step, stamped, 1);
}

/* Copies caught by a port change or a router reset */
static int copy_walk(int x, int y, int in_port, int in_vc, int branches, int step,
                     long long flit, int sign)
{
    struct hop_item start;

    router_at(x, y);
    if (((uint64_t)flit >> 61) != TYPE_SPIKE)
        fail("flit 0x%016llx at (%d,%d) is not a spike", (unsigned long long)flit, x, y);
    if (in_port < 0 || in_port > FA_REF_LOCAL || in_vc < 0 || in_vc > 1)
        fail("a copy cannot arrive on port %d VC %d at (%d,%d)", in_port, in_vc, x, y);
    if (branches < UNROUTED || branches > 0x1F)
        fail("branch mask %d at (%d,%d) is neither -1 nor a 5-bit mask", branches, x, y);
    start.x = x;
    start.y = y;
    start.port = in_port;
    start.vc = in_vc;
    start.links = 0;
    start.branches = branches;
    return walk(&start, step, (uint64_t)flit, sign);
}

int fa_ref_withdraw(int x, int y, int in_port, int in_vc, int branches, int step, long long flit)
{
    return copy_walk(x, y, in_port, in_vc, branches, step, flit, -1);
}

int fa_ref_resume(int x, int y, int in_port, int in_vc, int branches, int step, long long flit)
{
    return copy_walk(x, y, in_port, in_vc, branches, step, flit, 1);
}

void fa_ref_set_down(int x, int y, int down)
{
    struct router *router = router_at(x, y);
    int cls;

    if (down && !router->down)
        for (cls = 0; cls < FA_REF_CLASSES; cls++)
            router->errors[cls] = 0;
    router->down = (unsigned char)(down != 0);
}

/* Deliveries */
int fa_ref_deliver(int x, int y, int step, long long flit)
{
    struct expect *entry;

    router_at(x, y);
    entry = find_expect(y * width + x, step, (uint64_t)flit);
    if (entry == NULL)
        return 1;

    entry->group->outstanding--;
    if (--entry->count == 0)
        remove_expect(entry);
    return 0;
}

int fa_ref_release(int x, int y, int step)
{
    struct group *group;
    long missing;

    router_at(x, y);
    group = find_group(y * width + x, step);
    if (group == NULL)
        return 0;
    missing = group->outstanding;
    remove_group(group);
    return (int)missing;
}

int fa_ref_pending(int x, int y, int step)
{
    struct group *group;

    router_at(x, y);
    group = find_group(y * width + x, step);
    return group == NULL ? 0 : (int)group->outstanding;
}

/* Error counts */
long long fa_ref_errors(int x, int y, int cls)
{
    struct router *router = router_at(x, y);

    if (cls < 0 || cls >= FA_REF_CLASSES)
        fail("error class %d is outside 0 to %d", cls, FA_REF_CLASSES - 1);
    return router->errors[cls];
}

void fa_ref_add_errors(int x, int y, int cls, int count)
{
    struct router *router = router_at(x, y);

    if (cls < 0 || cls >= FA_REF_CLASSES)
        fail("error class %d is outside 0 to %d", cls, FA_REF_CLASSES - 1);
    router->errors[cls] += count;
}

/* Management next hop */
int fa_ref_mgmt_next(int x, int y, int dest_x, int dest_y)
{
    struct router *router = router_at(x, y);
    int distance;
    int port;

    if (dest_x < 0 || dest_x > 255 || dest_y < 0 || dest_y > 255)
        fail("destination (%d,%d) does not fit the 8-bit fields", dest_x, dest_y);
    if (dest_x > width - 1 || dest_y > height - 1) {
        router->errors[FA_REF_UNDELIVERABLE]++;
        return -1;
    }

    distance = (dest_x - x + width) % width;
    if (distance != 0) {
        port = 2 * distance <= width ? FA_REF_EAST : FA_REF_WEST;
    } else {
        distance = (dest_y - y + height) % height;
        if (distance == 0)
            return FA_REF_LOCAL;
        port = 2 * distance <= height ? FA_REF_NORTH : FA_REF_SOUTH;
    }

    if (!port_enabled(x, y, port)) {
        router->errors[FA_REF_UNDELIVERABLE]++;
        return -1;
    }
    return port;
}

/* Token dependency path */
#define PATH_UNSEEN (-2)
#define PATH_OPEN (-3)

static int *path_memo;

static int longest_from_input(int x, int y, int port, int vc);

/* Links from an output channel to the farthest release, -1 when none */
static int longest_from_output(int x, int y, int port, int vc)
{
    int next_x;
    int next_y;
    int rest;

    neighbour(x, y, port, &next_x, &next_y);
    if (!input_live(next_x, next_y, opposite(port), vc))
        return -1;
    rest = longest_from_input(next_x, next_y, opposite(port), vc);
    return rest < 0 ? -1 : rest + 1;
}

static int longest_from_input(int x, int y, int port, int vc)
{
    int *memo = &path_memo[(y * width + x) * 9 + (port == FA_REF_LOCAL ? 8 : 2 * port + vc)];
    int best = 0;
    int out_port;

    if (*memo == PATH_OPEN)
        fail("token dependencies form a cycle through (%d,%d) port %d VC %d", x, y, port, vc);
    if (*memo != PATH_UNSEEN)
        return *memo;
    *memo = PATH_OPEN;

    for (out_port = 0; out_port < FA_REF_LOCAL; out_port++) {
        int out_vc;

        for (out_vc = 0; out_vc < 2; out_vc++) {
            int rule_vc;
            int length;

            if (!output_live(x, y, out_port, out_vc))
                continue;
            if (port != FA_REF_LOCAL
                && (branch_rule(x, y, port, vc, out_port, &rule_vc) >= 0 || rule_vc != out_vc))
                continue;
            length = longest_from_output(x, y, out_port, out_vc);
            if (length > best)
                best = length;
        }
    }

    *memo = best;
    return best;
}

int fa_ref_longest_token_path(void)
{
    int best = 0;
    int tile;

    check_started();
    path_memo = (int *)allocate((size_t)width * height * 9, sizeof *path_memo);
    for (tile = 0; tile < width * height * 9; tile++)
        path_memo[tile] = PATH_UNSEEN;

    for (tile = 0; tile < width * height; tile++) {
        int length = longest_from_input(tile % width, tile / width, FA_REF_LOCAL, 0);

        if (length > best)
            best = length;
    }

    free(path_memo);
    path_memo = NULL;
    return best;
}
