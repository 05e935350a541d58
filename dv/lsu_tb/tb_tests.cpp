namespace ltb {}
