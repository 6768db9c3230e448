/* Self-test of the reference model against hand-worked cases */
#include "fa_ref.h"

#include <signal.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <sys/wait.h>
#include <unistd.h>

static int checks;
static int failures;

#define CHECK_EQUAL(actual, expected)                                                   \
    do {                                                                                \
        long long got = (long long)(actual);                                            \
        long long want = (long long)(expected);                                         \
        checks++;                                                                       \
        if (got != want) {                                                              \
            failures++;                                                                 \
            printf("  line %d: %s is %lld, expected %lld\n", __LINE__, #actual, got, want); \
        }                                                                               \
    } while (0)

enum { E = 1, W = 2, N = 4, S = 8, L = 16 };

static long long spike(int tree, int payload)
{
    return (long long)(((uint64_t)tree << 48) | (uint64_t)payload);
}

static long long stamp(long long flit, int x, int y)
{
    uint64_t value = (uint64_t)flit & ~(0xFFFFULL << 32);

    return (long long)(value | ((uint64_t)x << 40) | ((uint64_t)y << 32));
}

static long long torus_errors(int width, int height, int cls)
{
    long long total = 0;
    int x;
    int y;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            total += fa_ref_errors(x, y, cls);
    return total;
}

static int torus_pending(int width, int height, int step)
{
    int total = 0;
    int x;
    int y;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            total += fa_ref_pending(x, y, step);
    return total;
}

/* Tree 5 on a 4x4 torus, injected at (2,1) */
static void write_tree_five(void)
{
    fa_ref_set_entry(2, 1, 5, E | L);
    fa_ref_set_entry(3, 1, 5, E | N | L);
    fa_ref_set_entry(0, 1, 5, N | L);
    fa_ref_set_entry(0, 2, 5, L);
    fa_ref_set_entry(3, 2, 5, E | N | L);
    fa_ref_set_entry(3, 3, 5, N | L);
    fa_ref_set_entry(3, 0, 5, L);
}

static void test_multicast_tree(void)
{
    static const int tiles[7][2] = { { 2, 1 }, { 3, 1 }, { 0, 1 }, { 0, 2 }, { 3, 2 }, { 3, 3 }, { 3, 0 } };
    long long injected = spike(5, 0xBEEF) | (0xAAAALL << 32);
    long long delivered = stamp(injected, 2, 1);
    int vc1;
    int index;

    puts("multicast tree with dateline crossings");
    fa_ref_reset(4, 4);
    write_tree_five();

    /* (3,1) from west on VC0: east is the x dateline (VC1), north stays VC0 */
    CHECK_EQUAL(fa_ref_hop(3, 1, 1, 0, 5, &vc1), E | N | L);
    CHECK_EQUAL(vc1, E);

    /* (3,2) from south: the east branch is a Y-to-X turn */
    CHECK_EQUAL(fa_ref_hop(3, 2, 3, 0, 5, &vc1), N | L);
    CHECK_EQUAL(vc1, 0);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 1);

    /* (3,3) north is the y dateline */
    CHECK_EQUAL(fa_ref_hop(3, 3, 3, 0, 5, &vc1), N | L);
    CHECK_EQUAL(vc1, N);

    fa_ref_reset(4, 4);
    write_tree_five();
    fa_ref_inject(2, 1, 4, injected);

    /* One copy at each of the seven tiles, one Y-to-X turn at (3,2) */
    CHECK_EQUAL(torus_pending(4, 4, 4), 7);
    for (index = 0; index < 7; index++)
        CHECK_EQUAL(fa_ref_pending(tiles[index][0], tiles[index][1], 4), 1);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 1);
    CHECK_EQUAL(torus_errors(4, 4, 0), 1);
    CHECK_EQUAL(torus_errors(4, 4, 1), 0);
    CHECK_EQUAL(torus_errors(4, 4, 2), 0);
    CHECK_EQUAL(torus_errors(4, 4, 5), 0);

    /* Stamp, step and tile must all match */
    CHECK_EQUAL(fa_ref_deliver(3, 0, 4, injected), 1);
    CHECK_EQUAL(fa_ref_deliver(3, 0, 5, delivered), 1);
    CHECK_EQUAL(fa_ref_deliver(1, 0, 4, delivered), 1);
    CHECK_EQUAL(fa_ref_deliver(3, 0, 4, delivered), 0);
    CHECK_EQUAL(fa_ref_deliver(3, 0, 4, delivered), 1);
    CHECK_EQUAL(fa_ref_pending(3, 0, 4), 0);
    CHECK_EQUAL(fa_ref_release(3, 0, 4), 0);

    for (index = 0; index < 6; index++) {
        if (tiles[index][0] == 0 && tiles[index][1] == 2)
            continue;
        CHECK_EQUAL(fa_ref_deliver(tiles[index][0], tiles[index][1], 4, delivered), 0);
        CHECK_EQUAL(fa_ref_release(tiles[index][0], tiles[index][1], 4), 0);
    }

    /* (0,2) is released without its spike, which is then late */
    CHECK_EQUAL(fa_ref_release(0, 2, 4), 1);
    CHECK_EQUAL(fa_ref_pending(0, 2, 4), 0);
    CHECK_EQUAL(fa_ref_deliver(0, 2, 4, delivered), 1);
    CHECK_EQUAL(torus_pending(4, 4, 4), 0);
}

static void test_turns(void)
{
    int vc1;

    puts("U-turns and the second dateline crossing");
    fa_ref_reset(4, 4);

    /* X U-turn */
    fa_ref_set_entry(1, 1, 9, W | L);
    CHECK_EQUAL(fa_ref_hop(1, 1, 1, 0, 9, &vc1), L);
    CHECK_EQUAL(fa_ref_errors(1, 1, 0), 1);

    /* A Y-to-X turn toward a disabled port counts as TURN only */
    fa_ref_set_entry(1, 1, 12, E | L);
    fa_ref_set_port_enable(1, 1, W | N | S);
    CHECK_EQUAL(fa_ref_hop(1, 1, 3, 0, 12, &vc1), L);
    CHECK_EQUAL(fa_ref_errors(1, 1, 0), 2);
    CHECK_EQUAL(fa_ref_errors(1, 1, 1), 0);

    /* Y U-turn on VC1 with nothing left */
    fa_ref_set_entry(1, 1, 10, S);
    CHECK_EQUAL(fa_ref_hop(1, 1, 3, 1, 10, &vc1), 0);
    CHECK_EQUAL(fa_ref_errors(1, 1, 0), 3);
    CHECK_EQUAL(fa_ref_errors(1, 1, 2), 1);

    /* VC1 straight off the dateline continues on VC1, a second crossing is removed */
    fa_ref_reset(4, 4);
    fa_ref_set_entry(0, 0, 7, E | L);
    fa_ref_set_entry(1, 0, 7, E | L);
    fa_ref_set_entry(2, 0, 7, E | L);
    fa_ref_set_entry(3, 0, 7, E | L);
    CHECK_EQUAL(fa_ref_hop(0, 0, 1, 1, 7, &vc1), E | L);
    CHECK_EQUAL(vc1, E);
    CHECK_EQUAL(fa_ref_hop(3, 0, 1, 1, 7, &vc1), L);
    CHECK_EQUAL(fa_ref_errors(3, 0, 0), 1);

    /* From (1,0): VC0 to (3,0), VC1 across to (0,0) and on to (3,0), then removed */
    fa_ref_reset(4, 4);
    fa_ref_set_entry(0, 0, 7, E | L);
    fa_ref_set_entry(1, 0, 7, E | L);
    fa_ref_set_entry(2, 0, 7, E | L);
    fa_ref_set_entry(3, 0, 7, E | L);
    fa_ref_inject(1, 0, 0, spike(7, 1));
    CHECK_EQUAL(fa_ref_pending(0, 0, 0), 1);
    CHECK_EQUAL(fa_ref_pending(1, 0, 0), 2);
    CHECK_EQUAL(fa_ref_pending(2, 0, 0), 2);
    CHECK_EQUAL(fa_ref_pending(3, 0, 0), 2);
    CHECK_EQUAL(torus_pending(4, 4, 0), 7);
    CHECK_EQUAL(fa_ref_errors(3, 0, 0), 1);
    CHECK_EQUAL(torus_errors(4, 4, 0), 1);
    CHECK_EQUAL(fa_ref_deliver(2, 0, 0, stamp(spike(7, 1), 1, 0)), 0);
    CHECK_EQUAL(fa_ref_deliver(2, 0, 0, stamp(spike(7, 1), 1, 0)), 0);
    CHECK_EQUAL(fa_ref_deliver(2, 0, 0, stamp(spike(7, 1), 1, 0)), 1);
    CHECK_EQUAL(fa_ref_release(3, 0, 0), 2);
}

static void test_disabled_port(void)
{
    int vc1;

    puts("disabled ports");
    fa_ref_reset(4, 4);
    write_tree_five();
    fa_ref_set_port_enable(0, 1, E | W | S);
    fa_ref_inject(2, 1, 1, spike(5, 2));

    /* The north branch of (0,1) is removed, so (0,2) expects nothing */
    CHECK_EQUAL(torus_pending(4, 4, 1), 6);
    CHECK_EQUAL(fa_ref_pending(0, 1, 1), 1);
    CHECK_EQUAL(fa_ref_pending(0, 2, 1), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 1), 1);
    CHECK_EQUAL(torus_errors(4, 4, 1), 1);
    CHECK_EQUAL(torus_errors(4, 4, 0), 1);

    /* Only branch disabled */
    fa_ref_set_entry(0, 1, 11, N);
    CHECK_EQUAL(fa_ref_hop(0, 1, 4, 0, 11, &vc1), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 1), 2);
    CHECK_EQUAL(fa_ref_errors(0, 1, 2), 1);

    /* Sender enabled, receiver disabled */
    fa_ref_reset(4, 4);
    write_tree_five();
    fa_ref_set_port_enable(0, 2, E | W | N);
    fa_ref_inject(2, 1, 1, spike(5, 3));
    CHECK_EQUAL(fa_ref_pending(0, 2, 1), 0);
    CHECK_EQUAL(fa_ref_errors(0, 2, 5), 1);
    CHECK_EQUAL(torus_pending(4, 4, 1), 6);

    /* VC0 arriving on a dateline input */
    CHECK_EQUAL(fa_ref_hop(0, 1, 1, 0, 5, &vc1), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 5), 1);

    /* Errors the test provokes itself */
    fa_ref_add_errors(1, 2, 9, 3);
    CHECK_EQUAL(fa_ref_errors(1, 2, 9), 3);
    CHECK_EQUAL(fa_ref_errors(1, 2, 12), 0);
}

static void test_management(void)
{
    puts("management next hop");
    fa_ref_reset(4, 4);

    /* dx = 2 on a 4-wide ring is a tie and goes east, dy = 2 goes north */
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 2, 0), 0);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 3, 0), 1);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 1, 3), 0);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 2), 2);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 3), 3);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 1), 2);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 0), 4);
    CHECK_EQUAL(fa_ref_mgmt_next(3, 3, 1, 1), 0);
    CHECK_EQUAL(fa_ref_mgmt_next(2, 2, 2, 0), 2);
    CHECK_EQUAL(fa_ref_errors(0, 0, 6), 0);

    /* Outside the torus or through a disabled port */
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 4, 0), -1);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 4), -1);
    fa_ref_set_port_enable(0, 0, W | N | S);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 1, 0), -1);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 1), 2);
    CHECK_EQUAL(fa_ref_errors(0, 0, 6), 3);

    /* Odd sizes have no tie */
    fa_ref_reset(5, 3);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 3, 0), 1);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 2, 0), 0);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 0, 0, 2), 3);
    CHECK_EQUAL(fa_ref_mgmt_next(0, 2, 0, 0), 2);
}

static void test_longest_path(void)
{
    int x;
    int y;

    puts("longest token dependency path");

    /* 1x1: all ports stay disabled, the release waits on the local injection only */
    fa_ref_reset(1, 1);
    CHECK_EQUAL(fa_ref_longest_token_path(), 0);

    /* 1x1 forced on: east VC1 loops to west, turns north on VC1, south input releases */
    fa_ref_set_port_enable(0, 0, E | W | N | S);
    CHECK_EQUAL(fa_ref_longest_token_path(), 2);

    /* 1x2: y=0 north VC0, y=1 north VC1 across the dateline, y=0 north VC1, then stop (2H-1) */
    fa_ref_reset(1, 2);
    CHECK_EQUAL(fa_ref_longest_token_path(), 3);

    /* 2x1: the same ring in x */
    fa_ref_reset(2, 1);
    CHECK_EQUAL(fa_ref_longest_token_path(), 3);

    /* 2x2: 3 links around the row, turn north at y=0, 3 links around the column */
    fa_ref_reset(2, 2);
    CHECK_EQUAL(fa_ref_longest_token_path(), 6);

    /* 4x4: 2W-1 = 7 around row 0 from x=0, turn north at y=0, 2H-1 = 7 around the column */
    fa_ref_reset(4, 4);
    CHECK_EQUAL(fa_ref_longest_token_path(), 14);

    /* 4x4 with every y port disabled: the x rings alone, 2W-1 */
    for (y = 0; y < 4; y++)
        for (x = 0; x < 4; x++)
            fa_ref_set_port_enable(x, y, E | W);
    CHECK_EQUAL(fa_ref_longest_token_path(), 7);

    /* 3x5: 2W-1 = 5 plus 2H-1 = 9 */
    fa_ref_reset(3, 5);
    CHECK_EQUAL(fa_ref_longest_token_path(), 14);
}

/* Copies of tree 5 caught in mid-route by a port change or a router reset */
static void test_caught_copies(void)
{
    long long flit = stamp(spike(5, 0x77), 2, 1);
    int status = 0;
    pid_t child;

    puts("copies taken back and resumed");
    fa_ref_reset(4, 4);
    write_tree_five();
    fa_ref_inject(2, 1, 2, spike(5, 0x77));
    CHECK_EQUAL(torus_pending(4, 4, 2), 7);

    /* (3,1) has ejected; east and north wait. They feed five tiles and the turn at (3,2). */
    CHECK_EQUAL(fa_ref_withdraw(3, 1, 1, 0, E | N, 2, flit), 5);
    CHECK_EQUAL(torus_pending(4, 4, 2), 2);
    CHECK_EQUAL(torus_errors(4, 4, 0), 0);
    CHECK_EQUAL(fa_ref_resume(3, 1, 1, 0, E | N, 2, flit), 5);
    CHECK_EQUAL(torus_pending(4, 4, 2), 7);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 1);

    /* (0,1) in reset: the east branch of (3,1) ends there, and reset clears its counts */
    fa_ref_add_errors(0, 1, 5, 2);
    CHECK_EQUAL(fa_ref_withdraw(3, 1, 1, 0, E, 2, flit), 2);
    fa_ref_set_down(0, 1, 1);
    CHECK_EQUAL(fa_ref_errors(0, 1, 5), 0);
    CHECK_EQUAL(fa_ref_resume(3, 1, 1, 0, E, 2, flit), 0);
    CHECK_EQUAL(fa_ref_pending(0, 2, 2), 0);

    /* Back up with every port disabled: a copy on the way there is a dead arrival */
    fa_ref_set_down(0, 1, 0);
    fa_ref_set_port_enable(0, 1, 0);
    CHECK_EQUAL(fa_ref_resume(0, 1, 1, 1, -1, 2, flit), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 5), 1);
    CHECK_EQUAL(fa_ref_withdraw(0, 1, 1, 1, -1, 2, flit), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 5), 0);

    /* North of (3,1) disabled while the branch waits: counted there, nothing beyond */
    CHECK_EQUAL(fa_ref_withdraw(3, 1, 1, 0, N, 2, flit), 3);
    fa_ref_set_port_enable(3, 1, E | W | S);
    CHECK_EQUAL(fa_ref_resume(3, 1, 1, 0, N, 2, flit), 0);
    CHECK_EQUAL(fa_ref_errors(3, 1, 1), 1);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 0);
    CHECK_EQUAL(torus_pending(4, 4, 2), 2);

    /* A copy held in a disabled input is discarded whole */
    fa_ref_reset(4, 4);
    write_tree_five();
    fa_ref_inject(2, 1, 3, spike(5, 0x77));
    CHECK_EQUAL(fa_ref_withdraw(0, 1, 1, 1, N | L, 3, flit), 2);
    fa_ref_set_port_enable(0, 1, E | N | S);
    CHECK_EQUAL(fa_ref_resume(0, 1, 1, 1, N | L, 3, flit), 0);
    CHECK_EQUAL(torus_errors(4, 4, 1), 0);
    CHECK_EQUAL(fa_ref_withdraw(0, 1, 1, 1, N | L, 3, flit), 0);

    /* Its branch toward a port disabled with it counts as a removed waiting branch */
    fa_ref_set_port_enable(0, 1, E | S);
    CHECK_EQUAL(fa_ref_resume(0, 1, 1, 1, N | L, 3, flit), 0);
    CHECK_EQUAL(fa_ref_errors(0, 1, 1), 1);
    CHECK_EQUAL(torus_pending(4, 4, 3), 5);

    /* An arrival that was never routed, at (3,2) from the south */
    CHECK_EQUAL(fa_ref_withdraw(3, 2, 3, 0, -1, 3, flit), 3);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 0);
    CHECK_EQUAL(fa_ref_resume(3, 2, 3, 0, -1, 3, flit), 3);
    CHECK_EQUAL(fa_ref_errors(3, 2, 0), 1);

    /* Taking back a delivery that was never expected aborts */
    fflush(stdout);
    child = fork();
    if (child == 0) {
        if (freopen("/dev/null", "w", stderr) == NULL)
            _exit(2);
        fa_ref_withdraw(0, 2, 3, 0, L, 3, flit);
        _exit(0);
    }
    checks++;
    if (child < 0 || waitpid(child, &status, 0) != child || !WIFSIGNALED(status)
        || WTERMSIG(status) != SIGABRT) {
        failures++;
        puts("  taking back a delivery that was never expected did not abort");
    }
}

/* The model must abort on a read of an unwritten entry. */
static void test_unwritten_entry(void)
{
    int status = 0;
    pid_t child;

    puts("unwritten entry aborts");
    fflush(stdout);
    child = fork();
    if (child == 0) {
        int vc1;

        if (freopen("/dev/null", "w", stderr) == NULL)
            _exit(2);
        fa_ref_reset(2, 2);
        fa_ref_hop(0, 0, 4, 0, 3, &vc1);
        _exit(0);
    }
    checks++;
    if (child < 0 || waitpid(child, &status, 0) != child || !WIFSIGNALED(status)
        || WTERMSIG(status) != SIGABRT) {
        failures++;
        puts("  the hop on an unwritten entry did not abort");
    }
}

int main(void)
{
    test_multicast_tree();
    test_turns();
    test_disabled_port();
    test_management();
    test_longest_path();
    test_unwritten_entry();
    test_caught_copies();

    if (failures == 0) {
        printf("SELFTEST PASSED (%d checks)\n", checks);
        return 0;
    }
    printf("SELFTEST FAILED (%d of %d checks)\n", failures, checks);
    return 1;
}
